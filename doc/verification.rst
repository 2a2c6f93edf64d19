Verification plan
=================

The top-level testbench drives ``rfa_top`` through its ports only. It is written
from the interface specification, never from the RTL, and every expected value
comes from its own reference model. Its encodings are typed from the tables of
the specification, and ``make lint`` checks that the RTL headers agree with them.
It runs on cocotb 2.1 with Verilator, with cocotb-coverage for the cover points
and softfloatpy as the independent FP implementation.

Testbench
---------

The Python package ``dv/tb`` holds the environment. One loop runs on the
falling clock edge. It samples every output of the unit, runs the link, home
node and requester models for that cycle and drives every input, so a test is
a plain sequence of steps and runs are repeatable from their seed.

.. list-table:: Environment modules
   :header-rows: 1
   :widths: 18 82

   * - Module
     - Contents
   * - ``defs``
     - opcodes, sizes, statuses, message types, flit layouts, credit counts and
       the sizes of the unit, typed from the interface specification
   * - ``spec``
     - operand placement, the register map and reset values, the response
       bound, barrier words, RAM instance paths for fault injection
   * - ``flits``
     - packing and even parity per 32-bit slice for all seven channels
   * - ``links``
     - credit senders and receivers, fabric drops and bit flips, credit SYNC
   * - ``port_rules``
     - the link-layer rules of every output, checked in every cycle
   * - ``requester``
     - requester models with windows, acks, timers and back-off, and a raw
       requester for protocol-error tests
   * - ``home``
     - the home node with its memory image, directory and snoop generator
   * - ``model``
     - operation semantics, barrier model and the serial replay check
   * - ``env``
     - clock, reset, the cycle loop, APB master, SRAM fault injection,
       watchdog and the end-of-test checks
   * - ``coverage``
     - cover points and the coverage report

Encodings
~~~~~~~~~

``dv/tb/defs.py`` holds every encoding and size the benches use, typed from the
interface specification, the SECDED row widths included.

``make lint`` runs ``dv/check_defs.py`` (target ``lint-defs``), which reads
``rtl/rfa_widths.vh`` and ``rtl/rfa_defs.vh`` line by line. A header name
``RFA_X`` is compared with ``D.X``. Names that the specification does not
define (way-state, snoop-kind and duplicate-class encodings, the ALU tag width
and two channel counts inside the unit) are listed in the script and printed as
not compared. The check fails on a value that differs, on a name with no
mapping and on a line that is neither a declaration, a comment nor an include
guard.

Link models
~~~~~~~~~~~

Every channel starts with the initial credit counts of the specification. The
mesh and the home node return each credit in the cycle after the flit, as the
targets assume. Backpressure withholds credits at random on ``m_rsp``,
``m_evt``, ``m_hreq`` and ``m_snprsp``, but never for more than 16 cycles in a
row, so the mesh credit delay ``Cr`` of the response bound stays known.

Fabric faults act on ``s_req``, ``m_rsp`` and ``m_evt`` after the sender has
spent its credit. A dropped flit is never seen and returns no credit. A flipped
flit has exactly one bit inverted, data or parity, and is discarded whole by
its receiver. SYNC flits are faulted like any other flit. The ``s_req`` sender
sends a SYNC with its running count when it has work, is short of credits and
has seen no credit come back for 64 cycles. The receivers answer SYNCs on
``m_rsp`` and ``m_evt`` by returning the missing credits and fail the test if
a SYNC count is ahead by more than the initial credit count.

Every receiver fails the test on a flit sent without credit, a flit with bad
parity from the unit, or more credits returned than the channel has buffers.

The port rules watch every output, and the home-node inputs, at the ports in
every cycle the environment steps. Because they read ``s_hgnt`` and ``s_snp``
at the ports, a test that drives those inputs itself is still judged against
what the unit was sent. They fail the test on:

* another flit of the channel between the two beats of a WRITEBACK or of a
  snoop answer with data (``beats``)
* a nonzero unused field: the value of POISONED, RETRY and PROTOCOL_ERROR,
  every field of a SYNC but its count, the unused fields of WAKE, RELEASE,
  ACQUIRE_UNIQUE, WRITEBACK and INV without data, and status 5 or 6, event
  kind 3 or an unused ``m_hreq`` type (``unused_fields``)
* a SYNC count on ``m_rsp`` or ``m_evt`` other than the credited flits sent
  since reset, modulo 256 (``sync_count``)
* more ``s_snp`` credits than snoops answered (last flit sent) and snoops
  dropped for parity (``snoop_credit``)
* an ACQUIRE_UNIQUE of a line, or a WRITEBACK with a tag, whose WRITEBACK has
  had no WB_ACK with good parity yet (``writeback_ack``). A WB_ACK in one cycle
  allows the acquire in the next.
* CLEAN_INV answered with data and the dirty flag clear (``clean_inv_data``)

A bench can leave a rule off with ``env.rules.leave_off(rule, reason)``, and
the reason is logged as a warning.

Requester models
~~~~~~~~~~~~~~~~

Up to 128 requesters share ``s_req`` through a round-robin arbiter. Each keeps
its own window of 8, acks the first sequence without a final response on
every request, and sends an ACK when idle. Each request has its own timer. A
requester that times out resends the same flit bit for bit and keeps waiting,
because the unit may still be executing it. After RETRY it backs off for 16 to
64 cycles and resends. A test can also have a requester send a completed
request once more, ahead of the flit that acknowledges it, so the unit answers
it from the response pool. A requester fails the test on a response for a
sequence it has not sent, on a response that no copy of the request asked for
(see Response counts), and on an executed response that differs from an earlier
one for the same request. A late PROTOCOL_ERROR for a sequence that already has
a final response is ignored, as the specification allows.

Home-node model
~~~~~~~~~~~~~~~

The home node keeps the memory image with a poison bit per granule and a
precise directory, and records the unit as owner when it queues a GRANT. It
handles ``m_hreq`` in order with a configurable latency, random in stress
runs. It can answer RETRY and send the
CREDIT_GRANT later, stretch one line's latency, separate the two GRANT beats,
discard the data of a WRITEBACK from a non-owner while still answering WB_ACK,
and withhold WB_ACK until every earlier snoop of the line is answered.

The snoop generator picks owned lines that have queued work, with both snoop
types, at most one snoop outstanding per line and one per GRANT. Tests can
also aim a snoop at a given cycle, after every grant, or after the next grant
of one line.

The home node is a protocol checker. It fails the test on a second
ACQUIRE_UNIQUE for a line already granted, a credited acquire without a
CREDIT_GRANT, a WRITEBACK for a line the unit never owned, a beat out of order,
a snoop response for no snoop, an INV_RET_DIRTY answered without data while
the unit owned the line, and clean snoop data that differs from memory.

A WRITEBACK that follows the snoop answer of its line, with no GRANT between,
is taken as late only if it can have come from the writeback slot that
answered the snoop. It must carry the data, poison and dirty flag of the
answer (or be clean and equal memory when the answer had no data), and no
ACQUIRE_UNIQUE of the line may have come between the answer and the
WRITEBACK, because the unit waits for that WRITEBACK's WB_ACK first.

Checks
------

Every test that ends cleanly drains, takes every line back from the unit and
then runs the checks below.

Drain and sweep
   The test waits until every requester has a final response for every request
   (a watchdog fails it after 4,000 cycles with no flit from the unit, or
   after 12,000 in ``top_faults_seedN``, whose requesters wait 3,000 cycles
   before a resend and can lose both a response and its resend). The
   home node then snoops every line it records as owned with INV_RET_DIRTY and
   waits for every answer and WB_ACK, so its image is final.

Serial replay
   Each executed response (OK, CMP_FAIL, POISONED) belongs at the arrival of
   the copy that the unit accepted as NEW. Without a lost RETRY that is the
   first clean copy after the last RETRY seen, and each line is first replayed
   from its initial image in that order. A RETRY can be dropped on ``m_rsp`` or
   cross a copy in flight, so when that order fails, a depth-first search looks
   for another order that places every execution at one of its clean copies in
   increasing arrival order and agrees with every response. Every response and
   the final home image must match. Lines are checked separately, because their
   order against each other is free. Barrier operations are replayed in the
   same way, one barrier at a time, with APB staging writes placed where they
   were made. The RELEASE events must match the model's releases. Where
   ``m_evt`` lost flits, every RELEASE received must be one of the model's and
   no more may be missing than flits were lost.

Counter sums
   For every word a test names as a counter, the initial value plus the sum of
   every executed ADD equals the final value.

Unique responses
   No request ever gets two executed responses with different contents. The
   only allowed difference is a replay answered POISONED after a test has
   flipped two bits in both copies of the response pool.

Response counts
   For one requester and sequence between two resets, a copy is a flit of that
   ``(rid, seq)`` that reaches the unit with good parity. A flit dropped or
   corrupted on ``s_req`` is no copy. The unit answers every copy at most once:

   * a NEW copy exactly once, with PROTOCOL_ERROR, RETRY or its executed
     response (which a miss timeout can turn into RETRY)
   * a MERGE copy never, because the original's single response answers both
   * a REPLAY copy exactly once, with the stored response
   * a copy outside the window exactly once, with PROTOCOL_ERROR

   A response can also be lost on ``m_rsp``, so only an upper bound holds at
   every moment. When a response arrives, the responses received for its
   ``(rid, seq)`` must not outnumber the copies that reached the unit before
   it, and a response past that fails the test with its rid, seq and cycle.
   This holds however RETRY, resends, replays of a resend and merges are mixed.
   A response is matched to the request of its sequence that lies at most 128
   sequences behind the requester's ack. The specification sets no bound on a
   replay, and one can leave after the ack has moved on by more than two
   windows (17 sequences and 274 cycles were seen on fault seed 16).

   Whether a copy that arrives while its request is in the unit is merged or
   replayed depends on when the response was captured, which the ports do not
   show. That copy may get no response or one. A copy that arrives after the
   request's first executed response has been received finds its slot DONE
   (the response is captured before it leaves) or released by an ack, so it
   gets exactly one. When ``m_rsp`` lost no flit, the end check requires at
   least one response after the first executed one for each such copy. Copies
   of the last 200 cycles are left out.

   ``top_faults_seedN`` also records each response that the fabric drops or
   corrupts on ``m_rsp``. It requires a response at the port, received or
   lost, after every clean copy (a merged copy shares the one of its
   original), and it reports the longest wait from a copy to that response.
   A response lost inside the unit would show as a copy never answered or as
   a wait of at least the requester timeout, because only a resend would then
   bring a REPLAY.

   A raw requester counts against every flit it has sent with the sequence,
   because a raw test can reuse a sequence and a response is matched to the
   latest flit. The end check of late copies leaves raw requesters out.

Response bound
   Every executed request is answered within the specification's response
   bound ``B`` of its accepted copy, taken without home RETRY. The check is
   skipped, with a warning in the log, where the specification's assumptions
   are broken on purpose: home RETRY, a provoked miss timeout, stretched home
   latency and slow WB_ACK. The benches ``top_bound`` and ``top_resend``
   check the bound with home RETRY, passing their CREDIT_GRANT delay. The
   check takes ``K`` = ``ceil(N / H)`` even in tests that quarantine ways,
   which is stricter than the specification for those sets, except where a
   test gives the bound of a set with a quarantined way itself (Bench
   top_bound, Bench top_reach).

Double-bit errors in the cache make a granule poisoned at a moment the model
cannot know. A directed test names the set and bank it has flipped. The random
injection names the granule of every line the home node records as owned in
that set when the row is flipped, because no other line can be in the row. For
those granules a POISONED response is accepted in place of the replayed value,
the request writes nothing in the replay, and a poisoned granule in the final
image is accepted. The granule stays poisoned in the replay from then on,
unless the request covered two such granules (CAS128), because then either
one may be the poisoned one. A clean line loses its flipped granule when a
snoop or write-back takes it, because the home keeps its own valid copy. So
where the replay holds such a granule poisoned, an OK response is accepted
if it carries the last value the replay had before the flip, and the granule
is then valid again in the replay.

Tests
-----

Benches are grouped so that each Verilator build serves many tests. Seeds are
fixed in every test. ``RFA_LONG=1`` lengthens the target and fault runs and adds
five seeds to ``test_fault_injection_seeds``. CI does not set it.

The long fault runs are eight benches, ``top_faults_seed1`` to
``top_faults_seed8``, one per seed, so that ``dv/run_tests.py`` runs them side
by side on one model. They are part of CI. More seeds can be run outside CI by
naming them in ``RFA_FAULT_SEEDS`` (for example ``RFA_FAULT_SEEDS=9-24``), which
adds a bench ``top_faults_seedN`` for each of them and adds them to
``test_fault_injection_seeds`` as well. CI does not set it, so ``make test``
runs the fixed seeds only.

.. code-block:: sh

   RFA_FAULT_SEEDS=9-24 python3 dv/run_tests.py -j 2 --build build/soak \
       --bench top_faults_seed9,top_faults_seed10

We have run seeds 9 to 40 outside CI, one seed per command and two commands
at a time on one model, and the short runs of the same seeds in one command:

.. code-block:: sh

   RFA_FAULT_SEEDS=N python3 dv/run_tests.py -j 1 --build build/soak \
       --bench top_faults_seedN
   RFA_FAULT_SEEDS=9-40 python3 dv/run_tests.py -j 1 --build build/soak \
       --bench top_faults --test test_fault_injection_seeds

.. list-table:: Fault seeds run outside CI
   :header-rows: 1
   :widths: 30 20 10 10 30

   * - Test
     - Seeds
     - Passed
     - Failed
     - Wall time on the shared machine
   * - ``test_fault_seed``
     - 9 to 40
     - 32
     - 0
     - 96 to 297 s per seed
   * - ``test_fault_seed``
     - 1 to 8 (CI)
     - 8
     - 0
     - 103 to 140 s per seed
   * - ``test_fault_injection_seeds``
     - 1 to 3 and 9 to 40
     - 35
     - 0
     - 288 s in all

Each long run took 71,000 to 84,000 cycles of traffic. No clean copy went
unanswered in any of the 40 long runs. The slowest answer came 882 cycles
after its copy, far below the requester timeout of 3,000 cycles, so no resend
had to recover a response lost inside the unit. That answer was a REPLAY on
seed 27. ``rfa_resp`` gives completions priority over replays, and the
specification sets no bound on a replay.

Seed 32 had stopped on the earlier watchdog of 4,000 cycles. We reran it with
that watchdog and with the responses lost on ``m_rsp`` named in the watchdog
message. It stopped at cycle 82,167 on rid 44 seq 24, whose OK left the unit
at cycle 76,552 and was dropped on ``m_rsp``. The resend at cycle 79,539 was
dropped on ``s_req``, and the next one was due at cycle 82,539. The failure
was a testbench limit, and seed 32 passes with the watchdog of 12,000 cycles.

.. list-table:: Benches
   :header-rows: 1
   :widths: 20 20 60

   * - Bench
     - Build
     - Contents
   * - ``top_basic``
     - default
     - reset, integer operations, protocol errors, registers
   * - ``top_cases``
     - default
     - design-review cases, corner cases, snoop and link crossings
   * - ``top_targets``
     - default
     - the three performance targets
   * - ``top_faults``
     - default
     - fabric and SRAM fault injection over fixed seeds, directed error cases
   * - ``top_faults_seed1`` to ``top_faults_seed8``
     - default
     - one long fault run each
   * - ``top_sync``
     - default
     - FADD, monitors and barriers
   * - ``top_edges``
     - default
     - home-channel errors, error logs, quarantine, barrier wraps under
       drops, resets, the input buffer filling
   * - ``top_min``
     - minimal
     - options left out
   * - ``top_snoop``
     - default
     - snoops that find nothing in the unit, and a snoop at every cycle
       around the write of the one ADD or FADD queued on a clean line
   * - ``top_replay``
     - default
     - ACK flits and replays while m_rsp is stalled
   * - ``top_bound``
     - default
     - the response bound on its worst case
   * - ``top_readout``
     - default
     - the response bound on random traffic to crowded sets with a home that
       answers at once, and direct writebacks snooped as they leave
   * - ``top_resend``
     - default
     - the resend term ``R`` and the acquire order on ``m_hreq`` under home
       RETRY, with CREDIT_GRANTs sent in bursts
   * - ``top_reach``
     - default
     - cases that the other benches do not reach: the full input buffer, ways
       quarantined close together, random double flips outside the cache, and
       the response bound with every usable way of a set held by snooped chains
   * - ``top_monitor``
     - default
     - writes and snoops placed a few cycles before and after a MON_ARM on
       the same line
   * - ``top_spec``
     - default
     - SECDED syndromes, quarantine write-back, BAR_STAGE against barrier
       operations in flight, errors in the cycle of a log clear
   * - ``top_progress``
     - default
     - directed progress cases against the response bound
   * - ``top_credit_sync``
     - default
     - ``s_req`` SYNC flits with a count ahead or behind after two flips in one
       parity slice, a SYNC behind that arrives as the last credited flit
       leaves the input buffer, and a SYNC read as an ADD, with the mesh's
       credit count checked every cycle
   * - ``top_tagstage``
     - default
     - snoops, allocating hits and yield read-outs swept across the cycle of a
       victim pick on the same way, and across the last issues of a short
       chain while another line of the set waits. Each snoop answer must hold
       a prefix of the chain that includes every operation answered before
       the snoop was sent.
   * - ``top_pipeline``
     - default
     - requests, copies, acks, snoops and misses placed one to a few cycles
       apart on one line, one set or one resource, where a decision taken a
       cycle late would change what the ports show
   * - ``top_model_cases``
     - default
     - the rumur counterexamples replayed from their case files, those of the
       registered pipeline swept across the offset at which their two events
       meet
   * - ``top_hazards``
     - default
     - a request swept across the snoop read-out of an idle line, across the
       same read-out in a set whose other ways wait for fills and across a
       yield read-out of its line, a stream of requests answered RETRY for the
       line in the last usable way of a set, or for a line whose chain a miss
       timeout emptied, while a full tracker waits for that way, and a snoop
       swept across the resends that follow a miss timeout (see Bench
       top_hazards)
   * - ``top_scrub``
     - default
     - scrub progress over a full cache of idle lines with single flips,
       alone and beside dense ADD streams on other resident lines
   * - ``top_smoke``
     - default
     - an ADD that misses, an ADD that hits, a CAS that passes and one that
       fails, then a LOAD, on one word
   * - ``top_hold``
     - default
     - white-box count of the operations issued between a snoop match and
       its read-out, with a snoop 0 to 7 cycles after a fill and under
       set-pressure yields
   * - ``top_coh_hold``
     - default
     - a snoop hold request that waits behind a yield and a lower snoop slot
       while every writeback slot is full, seen inside rfa_coh
   * - ``top_snoop_fair``
     - default
     - a held snoop in slot 1 answered within one ownership while missing
       snoops stream through slot 0
   * - ``top_starve``
     - default
     - held snoops on bank-0 lines answered in time beside a one-word ADD
       stream on bank 0
   * - ``top_fadd_bank``
     - default
     - snoops, fills and victim read-outs beside FADD streams that write one
       bank in nearly every cycle
   * - ``top_bank_claim``
     - default
     - snoops beside a run of victimless fills after reset, and the scrub,
       each beside FADD or integer streams that write one bank
   * - ``top_held_room``
     - default
     - an integer ADD word beside six one-word FADD streams on its bank,
       with ``m_rsp`` credits back 8 to 10 cycles after each flit, so that
       held picks meet a short completion queue
   * - ``top_slow_mesh``
     - default
     - FADD streams, integer ADDs and mixed traffic with ``m_rsp`` credits
       back as late as 100 cycles, and home credits back as late as ``L``
   * - ``top_victim``
     - default
     - misses swept across the quarantine scan visit of a marked line, random
       misses beside scrub, snoops and quarantines, yields on chains that end
       near their read-out, and misses to a set with one usable way, each
       aimed at a veto of the victim pick
   * - ``top_fadd_race``
     - default
     - operations, snoops, copies, set pressure and a monitor placed 0 to 20
       cycles around a FADD on its granule, its line and its bank
   * - ``top_wb_turn``, ``top_wb_snoop``, ``top_wb_stream``
     - default
     - re-access and snoops of a victim from its pick to its WB_ACK, poisoned
       victims, home RETRY and a low miss timeout, in a full cache with a
       home that answers GRANT quickly and WB_ACK slowly, or the reverse
   * - ``top_trace``, ``top_trace_credits``
     - default, and small credit counts
     - specification rules that no other bench reached, with the link rules
       of every output checked in every cycle (see Specification trace)

The unit benches run one unit, or one shared leaf module, with its bound
checkers. Benches named with a size run the same tests at each size.

.. list-table:: Unit benches
   :header-rows: 1
   :widths: 25 75

   * - Bench
     - Contents
   * - ``rfa_cache``
     - the tag stage, the pipeline with forwarding, scrub, yield,
       quarantine and the victim pick, with atomic results checked against
       a line model, the hazards of the registered tag stage placed one
       cycle at a time, and the completion-queue entry kept for a held pick
   * - ``rfa_tracker``
     - chains, issue order, holds, timeouts, operand RAM errors, and the
       cases where the request pipeline meets a chain end, a miss
       acknowledge, a yield or a snoop, the rotating chain end pick and hold
       requests on empty chains
   * - ``rfa_coh``
     - with two miss buffers, snoop results back to back and in a mixed
       run, a snoop answered from a yield's writeback slot, the last buffer
       shared by a yield and an acknowledge, a miss on a line whose
       writeback starts in the same cycle, a read-out asked for once,
       writeback read-outs in request order, a victim read-out loaded
       ahead of waiting snoop read-outs after 64 cycles, and the turns of
       first acquires and writeback starts on ``m_hreq``
   * - ``rfa_request``
     - rfa_ingress and rfa_dedupe together (tests below)
   * - ``rfa_resp``, ``rfa_resp_two_credits``
     - rfa_resp at 8 and at 2 ``m_rsp`` credits, with stand-ins for the
       cache, rfa_sync, the tracker, rfa_ingress and the replay reads of
       rfa_dedupe, and a mesh that returns credits after a fixed, random or
       spaced delay (Unit tests of the bound mends)
   * - ``credit_cnt_8``, ``credit_cnt_part``
     - random traffic, drain and refill, and reset in traffic
   * - ``fifo_1``, ``fifo_4``, ``fifo_5``
     - balanced traffic, filling, draining, a pop then push and pop at
       full, and reset in traffic
   * - ``ram_sp_row``, ``ram_sp_odd``
     - random access, the two-cycle read and its hold, and error injection,
       also in the cycle of a write
   * - ``ram_1r1w_operand``, ``ram_1r1w_odd``
     - random access, a read of the address being written, which returns
       the old word, and error injection
   * - ``parity_32``, ``parity_55``, ``parity_338``
     - the generated parity of each 32-bit slice, and the checker's error
       and slice flags for one flipped data or parity bit
   * - ``secded_33_7`` to ``secded_260_10``
     - the encoder against a reference code, clean words, single and double
       flips, and triple flips never passed as clean

The unit bench ``rfa_cache`` drives the tracker, rfa_coh and rfa_err inputs of
the cache directly, so it can place a veto of the victim pick in the one cycle
where it applies. The tests below reach the vetoes that no top-level bench
reaches (see Bench top_victim). The covers are those of the checker of
rfa_cache, from runs of single tests with coverage, and the last column is the
result of the test on a copy of the RTL with only that veto taken out of
``rfa_cache_victim.v``.

.. list-table:: Tests of rfa_cache for the victim pick vetoes
   :header-rows: 1
   :widths: 28 40 14 18

   * - Test
     - Stimulus
     - Covers hit
     - Without the veto
   * - yield_take_then_victim_pick
     - A pressure yield is open on way 0 of a full set and way 3 is freed.
       The chain of way 0 ends in the cycle before the yield is taken, a miss
       of the set is shown new in the take cycle, and the pick of the next
       cycle meets the yield take record on its candidate.
     - ``c_veto_yield_record``, ``c_veto_yield_record_alone`` (1 each)
     - ``a_victim_not_held`` fired
   * - yield_take_beside_victim_pick
     - As above with the yield on way 3, and the free way 0 is snooped two
       cycles before the pick. The candidate of the pick cycle comes from a
       set with no allowed way, the tree names way 3, and its yield is taken
       in the pick cycle.
     - ``c_veto_unusable``
     - the same-cycle veto was removed as dead logic (design review, the
       table of the registered pipelines)
   * - quarantined_candidate_of_full_set
     - Way 3 of a full set is quarantined by the scan through the bench's
       stand-in map, ways 1 and 2 keep their chains and the idle way 0 is
       snooped while a miss of the set is shown. The candidate comes from a
       set with no allowed way and the tree names way 3.
     - ``c_veto_unusable``
     - the veto was removed as dead logic
   * - held_way_not_a_victim (existing)
     - A chain that ends around a snoop match, with misses of the full set
       shown until the read-out
     - ``c_veto_unusable``
     - both vetoes were removed as dead logic

The unit bench ``rfa_request`` joins rfa_ingress and rfa_dedupe in a small
wrapper and plays rfa_resp, rfa_sync and the tracker's room flags. Its model
judges every flit in the order it leaves I1, as the interface specification
orders the ack, the class and the pool reserve, and checks every allocation,
commit, immediate response, ack error and replay against it. Captures and
cancels take effect at the end of their cycle.

.. list-table:: Tests of rfa_request
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - copy_behind_at_gaps
     - a copy one to four flits behind its NEW original is merged
   * - ack_covers_sequence_ahead
     - an ack that covers the NEW or the REPLAY sequence one flit ahead
   * - last_pool_entries
     - two requests back to back with one and two pool entries left, with the
       request ahead refused, and a request whose own ack frees an entry of
       an empty pool
   * - last_tracker_entry
     - two atomics back to back with room for one in the tracker
   * - immediate_queue_full, replay_queue_full
     - the head waits while rfa_resp takes no immediate response or replay,
       and nothing is lost
   * - replay_after_release_and_reuse, replay_after_release_gap_one
     - a queued replay of s whose slot is released and then holds s + 8 is
       sent with the response of s, and s + 8 takes another pool entry
   * - random_few_requesters, random_one_requester
     - random copies, acks, captures, cancels and refusals, with every outcome
       reached
   * - ack_flit_hold_released_behind
     - with the pool full, an ACK flit that names a DONE slot holds its entry
       until I3, the flit one or two behind releases that slot, and the entry
       freed at the I3 drop is counted free and taken by the next request

The bench ``top_monitor`` places an event on a line close to a MON_ARM on it.
Each case has a line and an arming requester of its own. A write (FADD, ADD,
SWAP, a passing CAS) or a read (LOAD, a failing CAS) arrives one to six cycles
before or after the MON_ARM, on the same word or the other one, and snoops of
both kinds arrive up to eight cycles either side of it. The requester then arms
again on the line, so a missed WAKE or one for an earlier write changes its
count. The WAKEs of every requester must match the monitor model in number,
and none may arrive before its cause was sent. The model orders a loss ahead of
a request only when the request is answered after the line's next GRANT.

.. list-table:: Test plan
   :header-rows: 1
   :widths: 30 45 25

   * - Test
     - What it checks
     - Covers
   * - test_reset_quiet
     - valid, credit, PREADY and irq outputs low in reset while inputs are
       driven, no flit accepted in reset, a request in the first cycle after
       reset answered
     - Reset
   * - test_reset_mid_traffic
     - reset with misses, hits and snoops in flight, then traffic and every
       check again, the model restarting from the home image
     - Reset
   * - test_int_ops_hit
     - ADD, AND, OR, XOR, SMIN, SMAX, UMIN, UMAX, SWAP, CAS passing and failing,
       LOAD, at 32 and 64 bits, each on a resident line
     - Opcodes
   * - test_int_ops_miss
     - the same on missing lines, twelve lines in one set so victims are
       written back
     - Opcodes, writeback
   * - test_protocol_errors
     - bad opcode, size, alignment, barrier address, out-of-window sequence,
       ack over an IN_FLIGHT and a FREE slot, PROT_ERR_COUNT and IRQ_STATUS
     - Sequence window
   * - test_apb_registers
     - ID, BUILD, reset values, read-write fields, one wait state, W1C status,
       irq from IRQ_ENABLE, counter clear, PSLVERR on unmapped addresses
     - Registers
   * - test_dr1_back_to_back_same_line
     - two requests to one line 0 to 3 cycles apart, on hits and misses
     - DR1
   * - test_dr1_original_plus_copy
     - a copy right behind its original, merged and answered once
     - DR1
   * - test_dr2_snoop_same_cycle_as_hit
     - a snoop at -3 to +3 cycles from a hit, and a victim pick beside a hit
     - DR2
   * - test_dr3_packed_32bit_counters
     - 32-bit counters at line+0 and line+4 from 32 requesters
     - DR3
   * - test_dr3_cas128_beside_64bit
     - CAS128 on two granules mixed with 64-bit operations on either half
     - DR3
   * - test_dr4_fadd_then_op_every_gap
     - SWAP, LOAD, CAS and ADD behind an FADD on one granule, gaps 1 to 5
     - DR4
   * - test_dr5_five_hot_lines_one_set
     - five hot lines in one set under 64 requesters, response bound
     - DR5
   * - test_dr6_misses_to_pinned_set
     - 80 misses to a set whose four lines are hot, with snoops
     - DR6
   * - test_dr7_timeout_late_grant
     - miss timeout with a late grant, RETRY, resends behind the same fill,
       misses to the same set, MISS_TIMEOUT cause
     - DR7
   * - test_dr8_scrub_under_traffic
     - scrub every 4 cycles over four hot words, one single flip in each of
       their rows while the ADDs run, CORR_COUNT
     - DR8
   * - test_dr8_repeated_single_flips
     - scrub every cycle over four hot counters, a new single flip in a hot
       row only after the previous one has been rewritten, no lost update
     - DR8
   * - test_dr9_reset_mid_barrier
     - reset with arrivals counted, BAR_ARRIVE in the first cycle after reset
       answered RETRY during the walk and CMP_FAIL after it
     - DR9
   * - test_dr10_full_windows
     - 64 requesters with full windows on one word, progress to the end
     - DR10
   * - test_dr11_stream_with_bank_conflicts
     - a bank-0 stream with misses, snoops and scrub on bank 0 of other lines,
       the stream's own rate against 0.9 per cycle, response bound
     - DR11
   * - test_dr12_snoop_every_fill
     - a 64-deep chain with a snoop after every grant, response bound
     - DR12
   * - test_snoop_between_read_and_write
     - snoops 0 to 13 cycles after an atomic's flit, and against a stream
     - corner case 1
   * - test_retransmit_before_complete
     - timers shorter than the home latency, copies merged
     - corner case 2
   * - test_cas_poisoned_word_clean_neighbours
     - CAS, CAS128, ADD and LOAD on a poisoned granule answer POISONED and
       write nothing, neighbours pass, poison written back
     - corner case 3
   * - test_dbe_line_with_20_queued
     - a double flip on a line with 20 or more queued operations, POISONED on
       that granule only, UNCORR_COUNT, irq
     - corner case 4
   * - test_barrier_generation_wrap_late_arrival
     - 256 generations, then an arrival for generation 255 gets CMP_FAIL
     - corner case 5
   * - test_snoop_hold_4_5_40_queued
     - a snoop held on an acquire answers with the image after min(4, q)
       operations, q = 4, 5 and 40
     - Snoop hold
   * - test_snoop_crosses_writeback
     - snoops while a victim's WRITEBACK is held in the unit, data discarded at
       the home
     - Crossing cases
   * - test_snoop_hits_outstanding_acquire
     - a snoop between the two GRANT beats, held until the fill
     - Crossing cases
   * - test_home_retry_credit_grant
     - half the acquires refused, resent with the credit flag
     - Home-node protocol
   * - test_snoop_miss_answered_without_data
     - both snoop types on lines never held, taken back by a snoop, or
       written back and acknowledged, alone and beside queued work, each
       answered INV without data
     - Snoop outcomes
   * - test_ack_flit_sends_nothing
     - ACK flits whose sequence field names a DONE slot, with a stale ack and
       with one that releases lower slots, get no response, and the open DONE
       slots still replay once per resend
     - Sequence window
   * - test_new_request_behind_stalled_replays
     - with m_rsp credits withheld, resends spend every credit and back up in
       the unit, then a NEW request and an ACK flit get one response and none
     - Sequence window
   * - test_response_bound_deep_chain, test_response_bound_deep_chain_home_retry
     - a 56-deep chain on one line with four more hot lines in its set, a
       snoop after every GRANT, and every first acquire refused in the second
       test, against the response bound, printing the worst latency seen
     - Response bound
   * - test_response_bound_one_way_many_lines
     - one usable way in a set and every tracker entry on a line of its own
       there, against the response bound of a set with a quarantined way
     - Response bound
   * - test_response_bound_random_set_home_retry
     - random traffic from 64 full windows on six lines of one set, with home
       RETRY, snoops and barrier operations, against the response bound
     - Response bound
   * - test_sr1_credit_recovery
     - response drops until the unit sends SYNC, request drops and flips,
       REQ_PAR_DROPS equal to the flips made
     - SR1
   * - test_sr2_fill_vs_unread_victim
     - fast grants into sets whose dirty victims wait for slow WB_ACKs
     - SR2
   * - test_sr3_late_writeback
     - a WRITEBACK arriving after a CLEAN_INV answer is discarded
     - SR3
   * - test_sr4_pool_double_error_replay
     - a replay after a double flip in one pool copy matches the original and
       is counted, after double flips in both copies it is POISONED, and
       single flips in either copy are corrected and counted
     - SR4
   * - test_sr5_snoop_overtaken_by_wb_ack
     - WB_ACK withheld behind a snoop while the unit wants the line again
     - SR5
   * - test_sr6_timeout_under_held_snoop
     - a miss timeout while a snoop is held on the acquire (the GRANT spends
       600 cycles in transit, so the snoop arrives first)
     - SR6
   * - test_target_hit_latency
     - every opcode that can hit (integer, SWAP, CAS, LOAD, FADD and MON_ARM
       on 32 and 64 bits, and CAS128), each alone on an idle unit on two
       banks, worst latency against the target of 14 cycles
     - Targets
   * - test_target_contended_add
     - 64 requesters on one word with full windows after 300 cycles of
       warm-up, target 0.9 per cycle
     - Targets
   * - test_target_distinct_miss
     - distinct missing lines in a full cache, home latency 120 to GRANT
       beat 1 and to WB_ACK, target 0.12 per cycle
     - Targets
   * - test_fault_injection_seeds
     - 1% drops and 1/1000 flips on the three fabric channels, credit
       backpressure, single flips in the cache, operand, pool and writeback
       RAMs (each row at most once, so two never meet in one word),
       UNCORR_COUNT zero and REQ_PAR_DROPS equal to the flips made, then one
       directed single flip (CORR_COUNT) and one double flip (POISONED on its
       granule only, UNCORR_COUNT), on seeds 1 to 3
     - Targets
   * - test_fault_seed
     - per seed, 20,480 requests from 64 requesters: ADD on 16 counters,
       integer operations, FADD, CAS128, BAR_ARRIVE and BAR_QUERY on four
       barriers, with 1% drops and 1/1000 flips on the three fabric channels,
       credit backpressure, snoops aimed at lines with queued work, home RETRY
       on 5% of acquires, eight home-poisoned granules, scrub every 32 cycles,
       5% of completed requests sent once more, and SRAM flips every 30 to 90
       cycles (each row at most once): single flips in every RAM but the
       barrier table, and at random double flips in cache rows of sets with
       owned lines (counter sets excepted) and in one pool copy. The test
       prints one table of what was injected and observed and checks
       REQ_PAR_DROPS against the ``s_req`` flips, COMPLETION_COUNT against the
       executed requests, RETRY_COUNT and PROT_ERR_COUNT against the responses
       seen and lost, UNCORR_COUNT against the double flips that reached data
       and the UNCORR irq cause, and that every clean copy got a response
       at the port, besides every end-of-test check
     - Targets
   * - test_replay_search_backtracks
     - the order search keeps each execution at its own arrivals after it
       backs out of a choice
     - Checks
   * - test_three_quarantined_ways
     - double flips in bank 0 of all four ways of a set, POISONED on each
       line, QUARANTINE_COUNT 3, then six lines of the set from 16 requesters
       with snoops through the last way
     - DR5
   * - test_quarantine_keeps_last_way
     - three ways lost to double flips, a poisoned grant into the last way,
       then six lines of the set from 48 requesters with scrub, home RETRY,
       snoops and backpressure, QUARANTINE_COUNT 3 before and after
     - Errors and containment
   * - test_poisoned_grant_not_quarantined
     - a line with a home-poisoned granule granted four times, with scrub,
       leaves QUARANTINE_COUNT and UNCORR_COUNT at zero
     - Errors and containment
   * - test_fadd_fp32, test_fadd_fp64
     - every pair of special values, random values and eight requesters on
       one word, against softfloat
     - FADD
   * - test_monitor_wake
     - WAKE on a write by another requester, on loss of the line and on its
       own write, none after LOAD or a failing CAS
     - Monitors
   * - test_barrier_release
     - arrivals, one RELEASE per generation, wrong generation, staging while
       arrivals are counted, a barrier with no members
     - Barrier operations
   * - test_home_channel_errors
     - parity errors in slice 0 of every ``s_hgnt`` message type and on
       ``s_snp`` (dropped, credit back, snoop neither answered nor applied),
       a GRANT, RETRY, CREDIT_GRANT and WB_ACK for no miss buffer or
       writeback, a data-slice parity error poisoning its beat, each with
       HOME_ERR_LOG, IRQ_STATUS, ``irq`` and every counter read exactly, the
       first error kept, and a W1C of VALID that leaves ERR_LOG, IRQ_STATUS
       and the counters alone
     - Home-channel errors
   * - test_home_errors_on_live_lines
     - a CREDIT_GRANT to a miss buffer waiting for its GRANT, a second RETRY
       to a parked one, GRANT beat 0 twice and a slice-0 parity error on a
       real GRANT, each logged and followed by a reset and traffic checked
       against a fresh model
     - Home-channel errors
   * - test_err_log_every_ram
     - ERR_LOG, ERR_LOG_ROW, both counts and IRQ_STATUS after a single and a
       double flip in the cache data, tracker operand, both pool copies,
       writeback slot and barrier RAMs, an uncorrectable error replacing a
       logged correctable one, the poisoned writeback beat, and a BAR_STAGE
       rewriting a barrier row after a double flip
     - Errors and containment
   * - test_barrier_wrap_under_drops
     - 256 generations of one barrier with 1% drops and 1/1000 flips,
       staging writes applied at once and at a release, queries, late
       arrivals before and after the wrap, REQ_PAR_DROPS
     - Barrier operations, corner case 5
   * - test_quarantine_last_way_refused
     - double flips in all four ways of a set, three ways quarantined and the
       last one refused, then traffic to twelve lines of that set through the
       one usable way
     - Errors and containment
   * - test_reset_first_cycle_every_input
     - a request, a WB_ACK, a snoop and an APB read all in the first cycle
       after reset, the snoop aimed at a line that the reset dropped
     - Reset, Snoops
   * - test_reset_mid_traffic_everything
     - reset with misses, writebacks, snoops and barrier operations in
       flight, every register at its reset value, then traffic and barriers
       checked against a fresh model
     - Reset
   * - test_input_buffer_full
     - 32 bad opcodes with ``m_rsp`` credits withheld, so the eight-flit input
       buffer fills, a snoop answered meanwhile, every flit answered
       PROTOCOL_ERROR once the credits return
     - Link layer
   * - test_min_options_absent
     - FADD, CAS128, MON_ARM and barrier opcodes answer PROTOCOL_ERROR, BUILD
       and BAR_STATUS read zero, ``m_evt`` idle
     - Parameters
   * - test_min_int_traffic
     - random integer traffic with snoops on the minimal build
     - Parameters
   * - test_scrub_idle_lines_no_stream
     - all 256 ways hold idle lines, one single data-bit flip in each of the
       240 lines outside sets 0 to 3, then the scrub with SCRUB_INTERVAL 8.
       CORR_COUNT, polled over APB, must reach 240 within one pass of 256
       intervals plus 64 cycles (2,112 cycles) and stay there for another
       pass. UNCORR_COUNT zero, ERR_LOG and ERR_LOG_ROW match a flipped row,
       the CORR cause and ``irq`` set only after the enable
     - Scrub
   * - test_scrub_idle_lines_dense_stream
     - the same while six requesters keep full windows of 64-bit ADDs on all
       eight granules of the 16 lines in sets 0 to 3, so every bank is written
       about once per cycle, against the same bound. The stream stops when
       the count reaches 240 or after four bounds, and the integer results
       are checked by the serial replay and the counter sums
     - Scrub
   * - test_scrub_idle_lines_bank0_stream
     - the same with the ADDs on granule 0 of those lines only, so only bank 0
       is written
     - Scrub
   * - test_cold_fills_snoop_fadd_streams,
       test_cold_fills_snoop_fadd_streams_fast_home,
       test_cold_fills_snoop_integer_streams
     - after reset, 248 ADDs to new lines whose fills find an empty way,
       beside streams on bank 6, with snoops on a hot line that has ADDs
       queued and on an idle dirty line. Every snoop answered within 487
       cycles of its snoop, every request within ``B`` (see Bench
       top_bank_claim)
     - Snoops, Response bound, BC1
   * - test_scrub_beside_fadd_streams, test_scrub_beside_integer_streams
     - the flips of test_scrub_idle_lines_no_stream placed on bank 6, then
       the scrub enabled while streams write bank 6. CORR_COUNT must reach
       240 within 2,112 cycles with the streams still running
     - Scrub, BC3

Each target test prints one line in the form
``TARGET <name>: measured <x> target <y> PASS|FAIL`` and fails when the target
is missed. The targets are those of the requirements.

The hit-latency test also prints one ``HIT`` line per opcode and size with
its worse latency of the two banks. Each request follows a LOAD that brings
its line in and 48 idle cycles, so the requester's ACK has gone and nothing
else is in the unit.

In the distinct-miss test the home takes the specification's ``L`` (Response
bound) for every answer. GRANT beat 1 comes 120 cycles after its
ACQUIRE_UNIQUE and WB_ACK 120 cycles after beat 1 of its WRITEBACK. Because
``s_hgnt`` carries one flit per cycle, a GRANT whose beat 0 would meet
another answer moves both beats to the latest two free cycles before. When
the 16 cycles before hold no two free cycles in a row, the answer goes to
the first free cycles after 120, so an answer is later than 120 cycles only
then or when the unit holds its ``s_hgnt`` credits. The test prints the range of home answer times seen at the ports.
The rate is counted from the first WRITEBACK, once every miss evicts a line,
to the cycle in which fewer than four requests per requester are left to
send.

Bench top_bound
~~~~~~~~~~~~~~~

Each test checks every executed request against the response bound of the
specification at ``L`` = 120 and ``Cr`` = 1, at ``D`` = 80 and ``R`` = 16 with
home RETRY, and with ``K`` = ``N`` in the test whose set has quarantined
ways. It prints its worst latency, from the last clean copy of a request to
its final response, in a line starting ``BOUND``. The line also gives the
longest home answers seen at the ports, with home RETRY the longest resend
from a CREDIT_GRANT to its credited ACQUIRE_UNIQUE, and ``B`` at those
values. A test with home RETRY fails when a resend took longer than ``R``.
The home model sends the second GRANT beat 121 cycles after the ACQUIRE_UNIQUE at the
earliest, and a GRANT or CREDIT_GRANT queued behind other flits on ``s_hgnt``
comes later still. The tests keep ``B`` at the nominal values, which is the
stricter check. The nominal values also leave out the read-out wait ``V``,
the grant credit wait ``G``, the first-acquire wait ``Q``, the snoop answer
wait ``P`` and the waits inside the line work ``E`` of the specification,
so they are about 40 times below its bound (6,043 against 239,771 cycles
without RETRY).

The figures below are from one run of the bench on the RTL of 232f016
(``python3 dv/run_tests.py --bench top_bound``), the same RTL as the
``.ci/run`` of that commit.

.. list-table:: Response bound tests
   :header-rows: 1
   :widths: 28 44 16 12

   * - Test
     - Stimulus
     - Worst seen
     - ``B``
   * - test_response_bound_deep_chain
     - a 56-deep chain on one line, snooped one cycle after every GRANT, four
       more hot lines in its set, WB_ACK 112 cycles after the WRITEBACK
     - 2,111 cycles (35%)
     - 6,043
   * - test_response_bound_deep_chain_home_retry
     - the same, with every first acquire answered RETRY and its
       CREDIT_GRANT 80 cycles later
     - 4,951 cycles (38%)
     - 12,955
   * - test_response_bound_one_way_many_lines
     - three ways of the set quarantined by double flips, then eight full
       windows of ADDs (64 entries), each request on the next of 96 lines of
       the set
     - 9,472 cycles (40%)
     - 23,707
   * - test_response_bound_random_set_home_retry
     - 64 full windows on six lines of one set. Half of the operations are
       ADDs to a hot line snooped one cycle after every GRANT, the rest
       random integer operations on the other five lines, and one in ten a
       barrier operation on two staged barriers. Every first acquire is
       answered RETRY, random snoops go to lines with queued work, WB_ACK
       comes after 112 cycles, and the tracker stays full (57,323 RETRY
       answers to requesters).
     - 5,671 cycles (44%), 18 on a barrier operation
     - 12,955
   * - test_response_bound_one_way_many_lines_home_retry
     - the one-usable-way stimulus, with every first acquire answered RETRY
       and its CREDIT_GRANT 80 cycles later
     - 22,464 cycles (44%)
     - 51,355

In that run the home answered within ``L`` = 121 in the tests without
RETRY, and within ``L`` = 121 and ``D`` = 80 to 82 in the tests with it,
and the unit resent within 3 cycles of the CREDIT_GRANT.

With one usable way, every ownership completes the single operation of its
line. The late responses come 148 cycles apart, about one acquire and its fill
each, so a request at the end of the queue waits for about 64 ownerships.
The specification counts ``K`` = ``N`` = 64 ownerships for a set with a
quarantined way, and the test passes against that bound. With home RETRY
the worst request waited 22,464 cycles against 51,355. That is 351 cycles
for each of 64 ownerships, close to the 148 cycles above plus ``L + D``. We
did not run the same stimulus with four usable ways.

Two more tests aim at the resend term ``R``. The home answers in 1 to 3
cycles, so the low miss buffers are freed and taken again while the high
ones wait. Each test checks the response bound and fails when a resend takes
longer than ``R``.

.. list-table:: Resend tests
   :header-rows: 1
   :widths: 28 44 28

   * - Test
     - Stimulus
     - Longest resend before the new acquire order
   * - test_resend_under_load_highest_first
     - 64 requesters with 48 ADDs each, every request on a line of its own
       across the 64 sets, so every miss past the first 256 evicts a victim.
       Every first acquire is answered RETRY, and WB_ACK comes 1 to 3 cycles
       after the WRITEBACK. The CREDIT_GRANTs of miss buffers 0 to 7 follow
       their RETRY after one cycle. Those of buffers 8 to 15 are held until
       all eight are parked, or the first has waited 60 cycles, and then sent
       back to back, highest tag first.
     - 28 cycles (tag 6), 53 of 3,072 resends over ``R``
   * - test_resend_under_load_lowest_first
     - the same, lowest held tag first
     - 42 cycles (tag 2), 4 of 3,072 resends over ``R``

Both tests failed against ``R`` = 16 until rfa_coh took the acquire order of
the microarchitecture note (Acquire order). A trace of an earlier version of
the stimulus had shown two causes. The acquire pick served the lowest miss
buffer first with direct writebacks ahead of any acquire, and a CREDIT_GRANT
waited in the one grant queue behind a GRANT whose victim had not been read
out.

rfa_coh now sends credited resends first, in the order of their
CREDIT_GRANTs, gives writebacks and first acquires turns, and keeps GRANT
beats and the other messages in separate grant queues. Both tests pass
unchanged, and the longest resend was 7 cycles against ``R`` = 16. The
interface specification derives a worst case of 9 cycles (Response bound).
The bench ``top_resend`` checks the order itself.

Each resend test also fails unless one credit batch held all eight high miss
buffers and at least one victim was written back. Whether the eight park
together within the 60-cycle hold depends on the seed, and with writeback
read-outs served in the order they asked (microarchitecture note, Read-out
order) the highest-first test reaches a batch of eight with seed 90 and the
lowest-first test with seed 89. The run of 232f016 given above passed all
seven tests of the bench and gave these resend figures:

.. list-table:: Resend results
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Longest resend
     - Resends over ``R``
     - Credit batches (largest)
   * - test_resend_under_load_highest_first
     - 6 cycles (tag 1)
     - 0 of 3,072
     - 24 (8)
   * - test_resend_under_load_lowest_first
     - 5 cycles (tag 4)
     - 0 of 3,072
     - 23 (8)

The figures of ``top_reach`` and of the first three ``top_progress`` tests
were measured with
``python3 dv/run_tests.py --bench top_bound,top_progress,top_reach -j 2``
on the revision that counts ``K`` = ``N`` for a set with a quarantined way,
when all 12 tests of the three benches passed.

Bench top_resend
~~~~~~~~~~~~~~~~

This bench times every credited ACQUIRE_UNIQUE on ``m_hreq`` from its
CREDIT_GRANT on ``s_hgnt`` and judges the order of ``m_hreq`` while a resend
waits. Every first acquire is answered RETRY, and the home node holds the
CREDIT_GRANTs and sends them back to back in bursts, in shuffled order.
For a CREDIT_GRANT on ``s_hgnt`` in cycle ``c``, the resend waits from
``c + 2``. An acquire taken in one cycle is on ``m_hreq`` in the next, and a
WRITEBACK shows its beat 0 up to four cycles after its start. The bench
checks:

* every resend within ``R``, taken from the spec constant ``BOUND_RESEND``
* resends in CREDIT_GRANT order, so no resend leaves while an older one
  waits
* no first acquire on ``m_hreq`` from ``c + 3`` until the resend leaves
* no WRITEBACK beat 0 from ``c + 6``, and at most one from ``c + 3`` to
  ``c + 5``, because that writeback can have started before the resend was
  ready
* a resend for every CREDIT_GRANT
* the serial replay, the counter sums and the unique responses, and the
  response bound at ``L`` = 120, ``Cr`` = 1 and ``D`` = 80

.. list-table:: Tests of top_resend
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - test_resend_worst_case (seed 91)
     - Every way of sets 0 to 59 is made resident and dirty, and two lines of
       each of sets 60 to 63. 16 requesters then send 24 misses each to new
       lines of sets 0 to 59, so every miss evicts a dirty victim. The home
       answers in 1 to 3 cycles and WB_ACK comes 1 to 3 cycles after the
       WRITEBACK. The CREDIT_GRANTs are held until all 16 miss buffers are
       parked, or the first has waited 76 cycles, and then sent back to
       back. 8 requesters keep deep ADD chains on the eight hot lines of
       sets 60 to 63, which are snooped when a burst starts, and the home
       sends a random snoop in about 5% of the cycles. The test fails unless
       a burst of 16 CREDIT_GRANTs meets a WRITEBACK beat and a snoop
       answered with data.
   * - test_resend_random_long (seed 93)
     - 48 requesters send 128 operations each, 30% of them ADDs on eight
       counter lines and the rest random integer operations on six lines of
       every set. The home latency range changes every 1,500 cycles between
       1 to 4, 1 to 40 and 1 to 120 cycles, so that short answers crowd
       ``m_hreq`` now and then. CREDIT_GRANTs come 1 to 56 cycles after the
       RETRY, in shuffled bursts of up to 8 held for at most 24 cycles, and
       the home snoops a line with queued work in about 3% of the cycles.
       The test fails unless it saw a resend, a writeback and a snoop.

Each test logs one line starting ``RESEND`` with the longest and mean resend,
the resends over ``R``, the order, acquire and writeback errors and the
longest run of CREDIT_GRANTs. The bench was also run on a copy of the RTL
outside the product with the fixed-priority pick of the earlier rfa_coh, as
a deliberate test bug.

.. list-table:: Results of top_resend
   :header-rows: 1
   :widths: 20 20 30 30

   * - RTL
     - Test
     - Longest resend (over ``R``)
     - Order
   * - earlier fixed-priority pick
     - test_resend_worst_case
     - 26 cycles (16 of 425)
     - 180 resends out of order, 6 first acquires and 32 writebacks started
       while a resend waited
   * - earlier fixed-priority pick
     - test_resend_random_long
     - 77 cycles (3 of 1,718)
     - 278 resends out of order, 264 first acquires and 78 writebacks
   * - new acquire order
     - test_resend_worst_case
     - 6 cycles (0 of 429)
     - nothing out of order
   * - new acquire order
     - test_resend_random_long
     - 7 cycles (0 of 1,683)
     - nothing out of order

The bench takes about 1 min 45 s on one built model. Three rules of the
acquire order cannot be seen at the ports: the order of first acquires among
themselves, the turns of first acquires and writebacks, and the writeback
wait ``W``.

Bench top_reach
~~~~~~~~~~~~~~~

test_buffer_full_behind_retry fills the tracker with 64 misses that the home
node holds for 1,500 cycles and withholds the ``m_rsp`` credits while eight
more requesters send. Their RETRY answers use up the response credits, so the
head of the input buffer stalls and all eight ``s_req`` credits stay in the
buffer for 150 cycles, which reaches ``c_buffer_full``. Once the credits
return, every request must complete, and RETRY_COUNT, PROT_ERR_COUNT and
COMPLETION_COUNT must match what the requesters saw.

test_quarantine_ways_together makes one double flip in bank 0 of every way of
a full set, one way per cycle. ADDs on the flipped granules then arrive one to
three cycles apart, on all four lines or on the last two after two ways were
quarantined one at a time. Every ADD must be answered POISONED, and
QUARANTINE_COUNT must read 3 because the last usable way is refused, with
UNCORR_COUNT 4, CORR_COUNT 0, ERR_LOG and ERR_LOG_ROW on the first flip and
COMPLETION_COUNT exact. 48 ADDs on eight lines of the set must then complete
through the one usable way. In two more cases misses to new lines of the set
arrive with the reads. A line can then be taken as a victim before its chain
drains, so these cases check only that at most three ways are quarantined.

test_random_double_flips runs 6,400 requests from 32 requesters (counter ADDs,
integer operations and CAS128 on sets with six lines on four ways, FADD, and
barrier operations on six barriers) with snoops and credit backpressure. Every
40 to 120 cycles two random bits of a row not flipped before are inverted in
the operand RAM, a writeback slot or the barrier table. A barrier row is
flipped only while no operation on it is in flight, so every later operation
on that barrier must be answered POISONED. A slot is flipped while the
``m_hreq`` credits are held back for 80 cycles, so that victims wait in their
slots. Every other POISONED atomic must be explained by its own operand flip
made while it was in the unit, or by poison that a flipped slot put in the
home image before it was answered. The rest of the traffic must match the
model, the counter sums and the final image. UNCORR_COUNT must equal the
errors seen at the ports, plus at most the flipped slot beats that left
already poisoned. CORR_COUNT and QUARANTINE_COUNT must stay zero, every
ERR_LOG entry polled during the run must name a flipped row, and a flip in
each of the three RAMs must reach data.

test_bound_four_snooped_ways and test_bound_one_usable_way aim at the wait for
a way in the response bound, with the home latency at 120 cycles, WB_ACK 112
cycles after its WRITEBACK and the mesh returning credits at once. Seven
requesters keep ADDs queued on the hot lines of one set, which the home node
snoops one cycle after every GRANT, as its snoop rule allows. A side line of
the same set gets 40 ADDs from one requester. The first test has four hot
lines and all four ways usable. The second quarantines three ways first (as
in test_quarantine_ways_together) and has one hot line. Each test prints the
worst latency on the hot and the side lines and checks every request against
the bound without RETRY, ``B`` = 6,043 cycles in the first test and 23,707
cycles for the set with quarantined ways in the second. A snooped hot line frees its
way at the read-out while the side line waits for one. The worst latency is
630 cycles on the side line and 741 on a hot line with four usable ways, and
2,255 cycles on both with one (the three-bench run given under Bench
top_bound). With one
usable way, the side line's last requests wait until the hot chain has
completed the operations older than them.

Bench top_spec
~~~~~~~~~~~~~~

test_secded_syndrome_every_ram computes SYNDROME from the extended Hamming code
of the specification and compares it with ERR_LOG. In the cache data it flips
data bit 0, the poison bit, a random data bit, a random Hamming check bit, the
overall parity bit, two data bits, and a data bit with a check bit, each in a
set of its own. The tracker operand RAM, both pool copies and the barrier table
each get one single and one double flip of data bits. The examples of the
specification (0x83 and 0xC8) are checked against the test's own code first.
The writeback slots are left out here (``test_err_log_every_ram`` covers their
check-bit flips).

test_quarantine_writeback_timing makes a double flip in one granule of a
resident line, clean in one case and dirty in the other, and reads it. The way
must be quarantined within one scan round (256 cycles) of the read, a LOAD
between the quarantine and the write-back must hit, and the WRITEBACK must come
one round after QUARANTINE_COUNT was seen to rise, within 240 to 320 cycles on
the idle unit, with the dirty flag and only the flipped granule's poison bit. A
later ADD must acquire the line again. In ``make test`` the write-backs came
266 and 267 cycles after the count rose.

test_quarantine_writeback_deferred starts a stream of 384 ADDs from eight
requesters on another granule of a quarantined line 150 cycles after the
quarantine, so the chain holds work at the scan's next visit. The WRITEBACK
must then come at least two rounds after the quarantine, and at most four
operations that arrived before it may be answered after it (the hold of a
yield). In ``make test`` it came 777 cycles after the quarantine, after the
stream had ended at 546. A second line is taken by an INV_RET_DIRTY snoop 64
cycles after its quarantine. The answer must carry the poison bit of the
flipped granule, and no WRITEBACK of the line may follow in the next three
rounds.

test_bar_stage_against_operations_in_flight stages three members, then sends
four BAR_ARRIVE and one BAR_QUERY on one barrier in five consecutive cycles and
a BAR_STAGE write of two members whose PREADY cycle is swept from 40 cycles
after the first flit to 2 cycles before it. For each offset, a position of the
write in the ``s_req`` order must explain every answer and the RELEASE events,
with the operations answered before the setup phase ahead of it and those
arriving after the PREADY cycle behind it. The position found is handed to the
end-of-test barrier replay. Several positions can fit, because arrivals after
the first one can give the same answers either side of the write.

test_error_in_cycle_of_log_clear cannot see at the ports in which cycle an
error is found, so it compares registers with each other. A correctable error
is swept from 16 cycles before to 2 cycles after the PREADY cycle of a clear,
with an earlier error already logged, counted or pending. The outcome at each
offset must be a single step. ERR_LOG and the CORR cause keep an error found in
the clearing cycle, and CORR_COUNT loses it, so the log and cause steps must
sit at the same offset, one before the counter's. An unexpected WB_ACK is swept
the same way against HOME_ERR_LOG and the HOME_ERR cause, which must step at
the same offset. In ``make test`` the steps were at -8 (ERR_LOG and CORR), -7
(CORR_COUNT) and -2 (HOME_ERR_LOG and HOME_ERR) cycles from the step that saw
PREADY.

Bench top_progress
~~~~~~~~~~~~~~~~~~

Each test drives as hard as the ports allow and checks every executed request
against the response bound without RETRY (``B`` = 6,043 cycles at ``L`` = 120
and ``Cr`` = 1), with the home latency at 120 cycles. Each prints the worst
latency it saw in a line starting ``PROGRESS``.

.. list-table:: Progress tests
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - Stimulus
     - Worst seen
   * - test_set_pressure_several_sets
     - four sets with six hot lines each and no snoops, 64 requesters with
       full windows, WB_ACK 112 cycles after its WRITEBACK
     - 499 cycles
   * - test_reacquire_after_snoop_older_head_waiting
     - four hot lines hold a set and are snooped after every grant, and two
       more lines of the set join later with older heads waiting for a way
     - 741 cycles (hot line), 689 (waiting line)
   * - test_integer_head_on_fadd_bank
     - a one-word FP64 FADD stream from 56 full windows on bank 3, and ADDs
       on four resident lines at the same bank
     - 257 cycles (FADD), 146 (ADD), before the issue bound was checked
   * - test_integer_head_beside_fadd_streams
     - four one-word FP64 FADD streams on bank 3 of four lines, from 14 full
       windows each and longer than the response bound, and ADDs on four
       resident lines at the same bank
     - 96 cycles (FADD), 102 (ADD)

These stimuli aim at cases that the derivation of the bound may not count (set
pressure in several sets at once, a re-acquire that passes an older head, an
integer head beside FADD streams). Two of them are also counted at the
ports and printed. In the first test all four sets wrote back within one
window of 120 cycles. In the second, 33 acquires of a hot line were sent while
a request on a waiting line, older than every unanswered request of that hot
line, was still unanswered. The worst of the first three tests reaches 12% of
the bound, so they do not show that the bound holds for these cases. Their
figures are from the three-bench run given under Bench top_bound.

The two FADD tests keep every line resident and send no snoop, so no
ownership is lost and an integer ADD waits only for the issue of the entries
ahead of it. Each integer ADD is checked against an issue bound of
``19 x (a + 1) + 14 + 64 x (Cr + 1)`` cycles, where ``a`` is the number of
requests accepted before it and answered after its acceptance. The 19
cycles per entry are the 4 cycles from the FADD ahead on a granule and the
15 of the bank hold, and the rest is the hit-latency target and the response
term. Each test logs how many ADDs went over that bound and the closest one.
Note that the microarchitecture note bounds the bank hold at 18 picks with
room, and the test takes 15 cycles, so a failure of this check
alone does not show a breach of the note.

test_integer_head_on_fadd_bank passes against the issue bound, but a copy of
the RTL without the bank hold passes with the same figures, so that stimulus
never needs the hold. test_integer_head_beside_fadd_streams needs it. Four
streams on one bank write its S12 slot in every cycle, and that is the S10
write and result slot of an integer atomic picked two cycles later. On
the RTL before the bank hold counted the result slot as a limit, 32 of
the 128 ADDs went over their issue bound and 5 over ``B``, the worst
answered 6,745 cycles after its request. On a copy without the bank hold
the test trips ``a_blocked_head_issues``. With the change it passes, with
the worst ADD and FADD figures in the table. These runs and the copies,
which were deliberate test bugs outside the product, are described in the
design review (Guard-removal runs of TP1, TP2, TP6, RT7 and the bank hold,
and Review of the bank hold for completion-slot conflicts).

Bench top_fadd_bank
~~~~~~~~~~~~~~~~~~~

Four FADD streams run on bank 6, two on FP64 words and two on FP32 words, each
word in a line of its own and fed by six requesters with windows of two. An
FADD on a word issues at most every four cycles, so the four streams together
complete about one FADD per cycle and write bank 6 in almost every cycle. They
run for 8,330 cycles. Everything else a test places falls in the first 2,000
cycles, so every request and snoop still sees the streams for longer than the
response bound without RETRY (``B`` = 6,043 cycles at ``L`` = 120 and ``Cr`` =
1). The integer ADDs placed beside the streams use bank 1, so only the fills
and read-outs need bank 6. An integer head on the stream bank is the case of
test_integer_head_beside_fadd_streams in ``top_progress``.

The specification gives no cycle bound for a snoop answer. We therefore hold
each snoop to ``B``, from its flit on ``s_snp`` to the last flit of its answer,
and report how many answers took longer than 64 cycles. Every snoop
answer and every WRITEBACK must hold its line after a prefix of the line's
serial order. The prefix contains every request answered before the snoop flit
(or the WRITEBACK) and no request that reached the unit after the answer. The
usual end checks also run. When a request is late they are repeated without
the bound, so the line images are still compared.

.. list-table:: Tests of top_fadd_bank
   :header-rows: 1
   :widths: 22 30 24 24

   * - Test
     - Stimulus
     - Seen, claim in slot 8 (before the mend)
     - Seen, claim in slot 10
   * - test_snoop_on_fadd_bank
     - 24 idle resident lines, three in four dirty on bank 6, snooped one every
       50 cycles, and 12 lines snooped as one of two to six queued ADDs
       reaches the unit
     - passes, every snoop answered within 171 cycles, worst request 327
       cycles
     - passes, every snoop answered within 75 cycles, worst request 327
       cycles
   * - test_miss_fill_on_fadd_bank
     - 96 ADDs on 48 missing lines in sets with free ways, in bursts of eight
       lines every 300 cycles
     - 32 requests over ``B`` (worst 7,044 cycles), up to 6,925 cycles after
       the second GRANT beat of their line
     - passes, worst request 161 cycles, at most 46 cycles after the second
       GRANT beat
   * - test_victim_readout_on_fadd_bank
     - 24 misses into 12 full sets of lines dirty on bank 6, in bursts of six
       every 250 cycles
     - 2 requests over ``B`` (worst 7,494 cycles), up to 7,217 cycles after
       the second GRANT beat, all 24 victim WRITEBACKs sent while the streams
       ran
     - passes, worst request 357 cycles, the 24 miss ADDs within 169
       cycles, every victim WRITEBACK within 42 cycles of the acquire of its
       miss buffer
   * - test_miss_beside_fadd_granule_fast_home
     - one ADD on a missing line beside the granule streams, ``L`` = 20
     - the ADD answered after 3,278 cycles against ``B`` = 2,830, 3,251 cycles
       after its second GRANT beat, once the streams had ended
     - passes, the ADD answered after 62 cycles
   * - test_new_lines_between_fadds
     - 42 ADDs to new lines, one after every 40 FADDs, ``L`` = 120
     - 10 requests over ``B`` (worst 6,935 cycles), the home short of an
       ``s_hgnt`` credit for 7,477 cycles
     - passes, every ADD answered within 149 cycles, the home never short of
       an ``s_hgnt`` credit

Two more tests put the streams on one granule. Sixteen requesters with
windows of four keep 64-bit FADDs going to offset 0 of bank 6 in four lines
(sets 8 to 11), four requesters to a line. Here ``L`` is taken as the
specification counts it, from the cycle the home has an ``s_hgnt`` credit,
and each test also fails if the home took longer than the ``L`` of its bound.

* test_miss_beside_fadd_granule_fast_home has the home queue each GRANT 18
  cycles after its acquire (``L`` = 20, so ``B`` = 2,843) and places one ADD
  on a missing line 200 cycles into streams of 3,330 cycles.
* test_new_lines_between_fadds keeps ``L`` = 120 and places an ADD to a line
  not used before after every 40 FADD completions during the first 2,000
  cycles. The new lines share sets 16 to 23, so the later ones evict dirty
  lines.

The third column is a deliberate test bug, a copy of the RTL outside the
product whose blocked fills and read-outs claim slot 8 (design review BH5).
There the late accesses were answered only once the streams had ended, so
their waits measure the length of the streams and not a limit of the unit.
The unit kept the GRANT beats it could not write and with them the
``s_hgnt`` credits, so the home's later answers waited too (design review
CO5), and the home model saw answers delayed up to 7,008 cycles in the fill
test. In the product a fill or read-out held back by bank slots claims slot
10, and ``a_blocked_fill_taken`` and ``a_blocked_rdo_taken``
(rfa_pseudo_wait_sva) fire in any bench if one waits more than 34 cycles.

On the RTL before the bank hold for the completion slot and the one-way
tag-stage reads, all three tests failed: 4 snoop answers over ``B`` (worst
6,417 cycles) with the unit holding all four snoop slots, 16 fill requests
over ``B`` (worst 6,766) and 16 victim requests over ``B`` (worst 8,050), with
only 14 of the 24 victim WRITEBACKs sent while the streams ran.

We also ran copies of the bench with only two and three of the streams, on
that earlier RTL, which were not added to the suite. At 0.50 and 0.75 FADDs
per cycle every snoop was answered within 63 cycles, every miss ADD within
155 cycles and every victim WRITEBACK was sent while the streams ran. Those
copies fail only their check of the stream rate, so the late answers need
the bank written in every cycle.

On the present RTL, test_snoop_on_fadd_bank answers 11 of its snoops after
more than 64 cycles, the worst after 84 cycles, and every request within 327
cycles.

Snoop data, WRITEBACK data, the serial replay and the counter sums matched the
model in every test. The figures come from
``python3 dv/run_tests.py --bench top_fadd_bank``, in which each test took
22 to 39 s on one core. The granule tests were run alone with ``--test`` and
took about 12 s each.

test_fadd_completes_before_its_write runs without streams. An FADD is
answered from S10 and writes in S12 (microarchitecture note, Completion), so
this test puts requests close behind a lone FADD, where they meet its write
after its answer. It makes 37 lines resident with every word at 1.0 and then
runs one case every 48 cycles, each on a line of its own in an idle unit:

* an ADD on bank 3 of the FADD's line, 1, 2 or 3 cycles behind it,
* an FP32 FADD on bank 2 of the line, 1, 2 or 3 cycles behind,
* an ADD, SWAP, LOAD or FADD on the FADD's word, 1 to 5 cycles behind,
* a snoop (INV_RET_DIRTY) on the line 8 to 17 cycles behind a lone FADD,
* a MON_ARM on bank 5 one cycle behind, and an ADD on bank 6 40 cycles
  after the FADD.

Every lone FADD must be answered in 13 cycles, the ADD sent two cycles
behind must not reach S8 two cycles after the FADD (it would take the FADD's
result slot), the MON_ARM must get exactly one WAKE, after the later ADD,
and the end checks compare answers, snoop answers and the final image with
the model. The run measured 13 cycles for every lone FADD and 3 cycles from
the FADD to the ADD in S8.

Two deliberate test bugs, copies of the RTL outside the product, show what
the test and its neighbours catch:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Copy
     - Result
   * - the FADD pick leaves its result slot free
     - ``a_result_slot_input`` (rfa_alu_sva) fires at cycle 909. With the
       checkers off, the ADD reaches S8 two cycles after the FADD, the
       FADD's write is lost, and the end check finds 1.0 where the serial
       replay gives 2.0. The RTL before the FADD answer moved fails the same
       way, so this copy checks the result slot, not the early answer.
   * - ``rs_free_valid`` and ``tr_chain_end_*`` without their registers
     - the chain end of a lone FADD reaches the cache with the FADD in S12,
       and ``a_chain_end_after_fadd_write`` (rfa_cache_sva) fires in this
       test, in ``top_snoop::test_snoop_on_clean_line_with_one_fadd`` and in
       ``top_victim::test_victim_takes_way_after_fadd``. With the checkers
       off all three tests pass, because the pin is still cleared no earlier
       than the FADD's write record is applied, so the assertion is the only
       check that sees the lost margin.

Bench top_bank_claim
~~~~~~~~~~~~~~~~~~~~

This bench builds the two cases of the claim review (design review, BC1 and
BC3) that top_fadd_bank does not reach. The FADD streams are those of
top_fadd_bank with four requesters per word instead of six. The integer
streams are sixteen requesters with windows of two sending 64-bit ADDs to
offset 0 of bank 6 in the stream line of set 8. We keep them on one word
because same-word forwarding completes one ADD per cycle there. A first
version with ADDs on the four FADD words reached only 0.635 ADDs per cycle.

The cold-fill tests start from reset with six lines resident: the four stream
lines, a hot line in set 12 and an idle line in set 13, both made dirty on
bank 6. Twelve requesters with windows of two then send one ADD (bank 1) to
each of 248 new lines. Every new line finds an empty way in its set, so the
fills are victimless and follow one another on bank 6. Two more requesters
keep ADDs queued on bank 1 of the hot line while the misses last. The hot
line is snooped 300 cycles into the streams and again each time it is held
with work queued and has answered an ADD since its last GRANT, at least 200
cycles after the previous snoop, in turns of CLEAN_INV and INV_RET_DIRTY. The
idle line gets one INV_RET_DIRTY 1,000 cycles into the streams. Both answers
carry data, so each needs a read-out through bank 6.

The specification gives no separate bound for a snoop answer. Each snoop
sent while the streams run must be answered within 487 cycles of its flit on
``s_snp``, the read-out wait ``V`` of a snoop slot (``9T`` = 423 cycles) and
64 cycles for the rest of its line work. That is far inside the ``E + V``
of the Response bound (4,364 cycles) and is the stricter check. Every
request must be answered within ``B``, every snoop
answer and WRITEBACK must hold a prefix of its line's serial order as in
top_fadd_bank, and the usual end checks run. The streams must keep 0.8
completions per cycle, below the 0.9 of top_fadd_bank, because every fill
beat 1 and read-out takes a slot of bank 6 through its claim. The
fast-home test has the home queue each GRANT 18 cycles after its acquire
(``L`` = 20, ``B`` = 2,843), so fills reach the unit closer together. There
the 248 misses took 1,196 cycles, against 1,964 and 2,010 cycles in the other
two tests, which queue each GRANT after 104 cycles (``L`` = 120, ``B`` =
6,043).

The scrub tests fill the cache with 256 idle lines as top_scrub does, with a
home latency of 24, and set SCRUB_INTERVAL to 8. The streams start, a single
data-bit flip goes into bank 6 of each of the 240 lines outside sets 8 to 11,
and after 400 cycles of streams alone, which must reach 0.9 completions per
cycle, CTRL.SCRUB_EN is set. CORR_COUNT must reach 240 within the bound of
top_scrub (256 intervals plus 64 cycles, 2,112 cycles) while the streams
still run. They run for two bounds after the enable. The count must then
stay at 240 for another pass, UNCORR_COUNT must be zero, ERR_LOG and
ERR_LOG_ROW must match a flipped row and IRQ_STATUS must hold CORR. A test
that falls short polls on for two bounds after the streams stop and reports
when the scrub caught up.

.. list-table:: Tests of top_bank_claim
   :header-rows: 1
   :widths: 22 26 26 26

   * - Test
     - Seen in the product
     - Copy A, issue logic before the claim change
     - Copy B, copy A without rfa_pseudo_wait_sva
   * - test_cold_fills_snoop_fadd_streams
     - passes, the last miss answered 2,161 cycles into the streams, 10
       snoops within 87 cycles (2 over 64), worst request 253 cycles,
       0.928 FADDs per cycle
     - ``a_blocked_fill_taken`` stops the simulation at 9,896 ns
     - fails: 28 requests over ``B`` (worst 10,122 cycles), 3 snoops over
       487 (worst 9,953 cycles), the last miss answered 11,998 cycles
       into streams of 10,530 cycles
   * - test_cold_fills_snoop_fadd_streams_fast_home
     - passes, the last miss answered 1,375 cycles into the streams, 6 snoops
       within 124 cycles (5 over 64), worst request 175 cycles, 0.920
       FADDs per cycle
     - ``a_blocked_rdo_taken`` stops the simulation at 7,506 ns
     - fails: 4 hot-line ADDs over ``B`` (worst 6,014 cycles), every snoop
       within 253 cycles
   * - test_cold_fills_snoop_integer_streams
     - passes, the last miss answered 2,210 cycles into the streams, 10
       snoops within 57 cycles, worst request 254 cycles, 0.955 ADDs per
       cycle
     - ``a_blocked_rdo_taken`` stops the simulation at 8,296 ns
     - fails: the hot-line snoop answered after 2,021 cycles and the
       idle-line snoop after 1,330 cycles, against 487. Both
       waited until the last miss was answered
   * - test_scrub_beside_fadd_streams
     - passes, 240 corrections 2,109 cycles after the enable, 3 inside the
       bound, 1.000 FADDs per cycle before the scrub and 0.533 beside it
     - fails: CORR_COUNT 0 after 4,224 cycles of scrub beside the streams,
       all 240 corrected 2,052 cycles after they stopped
     - the same as copy A
   * - test_scrub_beside_integer_streams
     - passes, 240 corrections 2,064 cycles after the enable, 1.000 ADDs per
       cycle before the scrub and 0.753 beside it
     - passes, with the same figures
     - passes, with the same figures

Both copies are deliberate test bugs outside the product. Copy A takes
``rfa_cache_issue.v`` from before the claim change and keeps every other
file, the checkers included. Its blocked fills and read-outs claim slot 8
(design review BH5), claims do not take turns, and the scrub makes no
reservation while an FADD holds slot 8. A checker that fires stops the
simulator, so each test was run alone with ``--test``. Copy B also leaves
``rfa_pseudo_wait_sva.sv`` out of ``rtl/rfa_sva.f`` to show the checks of
the tests themselves. No switch or parameter in the product selects either
copy. The integer scrub test passes on both copies, so it does not depend on
the change. It stays in the bench as the integer variant of BC3.

In the product every snoop answer, WRITEBACK, serial replay and counter sum
matched the model, and no WRITEBACK was sent while the misses ran. The
figures come from ``python3 dv/run_tests.py --bench top_bank_claim``, which took
78 s for the five tests.

Unit tests of the bound mends
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four RTL changes bound waits that the Response bound of the interface
specification counts. A held pick keeps a completion-queue entry
(rfa_cache_issue), first acquires and writeback starts take strict turns on
``m_hreq`` (rfa_coh_wb), the chain end pick rotates and a hold on an empty
chain is answered at once (rfa_tracker_end, rfa_tracker_chain), and rfa_resp
gives the send after a forced immediate response to the completion queue
and sends other responses only from an empty queue. The ports cannot place
most of these cases, so each change has unit tests. Each test was run on a
copy of the RTL without its change, which is a deliberate test bug outside
the product, with the new test file and the checkers of that RTL unless a
new checker is named. No switch or parameter in the product selects the
old logic.

.. list-table:: Unit tests of the bound mends
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Stimulus and check
     - On the copy without the change
   * - ``rfa_cache::held_pick_keeps_room``
     - An integer stream on bank 5 fills the completion queue, and the
       bench's stand-in for rfa_resp then frees one entry every third cycle
       while the tracker claims bank 2 for a held head in every pick. Every
       held pick must find room, and no freed entry may go unused.
     - fails, 19 of 30 held picks without room. With the new rfa_cache_sva
       bound as well, ``a_hold_keeps_entry`` fires first, at cycle 90.
   * - ``rfa_coh::first_acquire_between_writeback_starts``
     - Four acquires without victims take every ``m_hreq`` credit, and the
       home keeps the credits. Two misses with victims then wait in the
       first queue with both victims written into the RAM, and the home
       returns the credits one at a time in relative cycles 0, 1, 2, 5 and
       6. The order on ``m_hreq`` must be acquire, writeback, acquire,
       writeback.
     - fails with the order acquire, writeback, writeback, acquire. With
       the new rfa_coh_wb_sva, ``a_first_passed_once`` fires.
   * - ``rfa_coh::first_acquire_passed_once``
     - 20 runs of 1,500 cycles of misses with victims, yields, snoops of
       writeback lines and home RETRYs, with ``m_hreq`` credits back in the
       cycle after the flit for most of the run and later in some spells.
       No first acquire may be passed by two writeback starts, and the
       checker bounds the wait at the head.
     - passes. Two miss buffers seldom queue in this traffic, so the test
       stresses the checkers rather than the change.
   * - ``rfa_tracker::empty_chain_ends_beside_a_stream_of_chains``
     - Chain X sits in slot 20 while one-entry chains, one new line per
       cycle, each freed 10 cycles after its lookup, run on the lower
       slots. A hold request delays one end, so that two chains are empty
       in every cycle from then on. X must end within ``NUM_ENTRY - 1``
       passed picks of its free.
     - fails, "chain X freed in 120 ended in [382], limit 185". With a
       first version of the new checker, ``a_end_wait_bounded`` of slot 20
       stopped the simulation.
   * - ``rfa_tracker::hold_requests_on_empty_chains``
     - Hold requests in five cycle orders: on the only candidate in the
       cycle it ends, on two candidates in either order, a second hold on
       one chain, a hold in the cycle of the last free, and a request that
       joins in the cycle of the hold. Every hold gives one done, in the
       next cycle when the chain is empty, a chain that had a hold gives
       none, and the joining request does not issue under the hold.
     - fails only on the timing, "picked: line 0 hold dones in [15],
       expected [14]", because the done came a cycle later on that RTL. It
       shows the new path and no hazard of the old one.
   * - ``rfa_resp::slow_credits_keep_completions``
     - Credits come back 40 or more cycles apart, RETRYs always wait, and
       20 completions are written after the first credits are spent. The
       flits are checked against ``O`` and the send order against the
       turn rule.
     - fails in both benches. The completions written from cycle 200 to
       2,100 were not sent by cycle 7,000, with 165 turn errors. With the
       new rfa_resp_sva, ``a_completion_turn`` stops the simulation at
       cycle 246.
   * - ``rfa_resp::replay_reads_keep_captures``
     - A copy of a completed request is committed in every cycle, so the
       stand-in of rfa_dedupe reads the pool for a replay whenever its
       output queue has room, and credits come back at once. 30
       completions are written and checked against ``O``.
     - fails in both benches. The completions written from cycle 25 to
       1,475 were not sent by cycle 2,000, against a bound of 76 cycles. It
       fails the same way with the completion turn alone.
   * - ``rfa_resp::random_credit_timing``
     - Eight phases with every source at once, credit delays from 0 to
       ``33 * RSP_CREDITS + 40`` cycles and gaps of 36 and 40 cycles
       between credits. Each phase checks ``O``, the immediate wait and
       ``S`` in cycles for the largest credit delay it saw, the send order,
       the flit contents and the capture order, and a credit in every cycle
       while ``Cr`` is at most ``RSP_CREDITS - 2``.
     - fails with turn errors, in phase 4 at 8 credits and in phase 5 at 2
   * - ``rfa_resp::full_rate_beside_retries``
     - Completions in every cycle with RETRYs always waiting and credits
       back at once. At least 1,997 sends in 2,000 cycles, and at least one
       RETRY per 34 sends.
     - passes, as it should, because the changes alter no send while a
       credit is there in every cycle

The tests of rfa_resp run in both benches, at 8 and at 2 credits. The
bench checks the exact forms of ``O``, the immediate wait and ``S``, which
lie at or below the closed forms of the specification. One phase of
random_credit_timing has random capture stalls, which rfa_dedupe does not
produce, and skips the check of ``O``. The first phases run under the
credit loop of the shipped mesh and the later ones far past it. At 8
credits the run gave:

.. list-table:: Waits in random_credit_timing at 8 credits
   :header-rows: 1
   :widths: 10 18 24 24 24

   * - Phase
     - Longest credit delay
     - Completion wait (``O``)
     - Immediate wait (bound)
     - Atomic send wait (``S``)
   * - 0
     - 1
     - 4 (76)
     - 42 (76)
     - 0 (5)
   * - 1
     - 0
     - 66 (76)
     - 66 (76)
     - 1 (5)
   * - 2
     - 8
     - 5 (94)
     - 57 (80)
     - 1 (7)
   * - 3
     - 10
     - 15, not checked
     - 70 (84)
     - 5 (9)
   * - 4
     - 90
     - 949 (1,289)
     - 137 (244)
     - 78 (177)
   * - 5
     - 294
     - 1,926 (5,037)
     - 148 (652)
     - 147 (585)
   * - 6
     - 303
     - 1,900 (5,190)
     - 572 (670)
     - 266 (603)
   * - 7
     - 326
     - 133 (5,581)
     - 164 (716)
     - 81 (649)

In the same run slow_credits_keep_completions saw credit delays up to 326
cycles and sent all 20 completions, and replay_reads_keep_captures sent
1,936 replays beside 30 completions, the slowest sent 3 cycles after its
write.

The checkers that came with the changes are bound in every bench that
builds their unit:

.. list-table:: Checks of the bound mends
   :header-rows: 1
   :widths: 32 20 48

   * - Label
     - Checker
     - What it checks
   * - ``a_hold_keeps_entry``, ``a_held_pick_has_room``
     - rfa_cache_sva
     - the kept entry is free from the cycle after a hold to its held
       pick, and the held pick has room
   * - ``a_blocked_head_issues``, ``a_oldest_head_issues``
     - rfa_bank_claim_sva
     - the oldest ready head issues within 18 picks with room
       (``BLOCKED_BOUND``), for any credit timing
   * - ``a_owed_head``, ``a_first_passed_once``
     - rfa_coh_wb_sva
     - a first acquire waits while ``acq_owed_reg`` is set, and at most
       one writeback start passes a first acquire at the head of its queue
   * - ``a_first_wait_bounded``
     - rfa_coh_wb_sva
     - the wait at the head is at most ``6 + k * r`` cycles, armed only
       while the credits come back in the cycle after their flits
   * - ``a_end_wait_bounded``, ``a_empty_chain_ends``
     - rfa_tracker_sva
     - a candidate is passed over at most ``NUM_ENTRY - 1`` times in a
       row, and an empty chain ends within ``NUM_ENTRY - 1`` cycles of
       becoming empty, not counting cycles in which it owes a done
   * - ``a_no_done_owed_when_empty``, ``a_no_done_owed_after_end``,
       ``a_done_owed_leaves``, ``a_direct_done_next``,
       ``a_direct_done_onehot``
     - rfa_tracker_sva
     - an empty or ended chain never owes a done, an owed done waits only
       behind other dones, and the done of a hold on an empty chain leaves
       in the next cycle with its set and way
   * - ``a_completion_turn``, ``a_atomic_send_wait``,
       ``a_immediate_after_age``
     - rfa_resp_sva
     - the send order of rfa_resp counted in sends, for any credit timing

The covers that came with them, and where they were hit:

.. list-table:: Covers of the bound mends
   :header-rows: 1
   :widths: 36 64

   * - Cover
     - Hits
   * - ``c_hold_waits_for_room``, ``c_held_pick_after_refused_pick``
       (rfa_cache_sva)
     - 28 and 26 times in ``rfa_cache``, 19 and 11 times in
       ``top_held_room``, in a coverage build of those two benches
   * - ``c_first_wait_armed``, ``c_first_passed`` (rfa_coh_wb_sva)
     - 12 and 18 times in ``rfa_coh``
   * - ``c_end_wrap``, ``c_hold_direct`` (rfa_tracker_sva)
     - 25 and 3 times in ``rfa_tracker``
   * - ``c_completion_beside_aged_immediate``,
       ``c_other_send_beside_aged_immediate`` (rfa_resp_sva)
     - 67 and 20 times in ``rfa_resp``, 84 and 22 times in
       ``rfa_resp_two_credits``

The hits of rfa_coh_wb_sva and rfa_tracker_sva come from
``python3 dv/run_tests.py --bench rfa_tracker,rfa_coh --coverage`` on
8f7ee4c, in which the 30 tests of the two benches passed. We did not see
which top-level benches hit them. The ``make coverage`` of the ``.ci/run`` of
232f016 hit every one of them (Coverage note).

Bench top_held_room
~~~~~~~~~~~~~~~~~~~

This bench reaches at the ports the case behind the kept entry of a held
pick. An integer ADD word shares bank 6 with six one-word FADD streams, each
fed by six requesters with windows of three, and eight requesters with
windows of two keep ADDs queued on the integer word. The mesh returns each
``m_rsp`` credit 8, 9 or 10 cycles after its flit, longer than the
``RSP_CREDITS - 2`` cycles in which the unit never runs short of credits, so
the completion queue fills and every entry that rfa_resp frees is wanted.
The streams run for 4,000 cycles.

The test watches rfa_cache_issue. Every held pick must find room in the
completion queue, the queue must run short at least once, at least 50 holds
must reach their held pick, and every claimed head must issue within
``19 + S`` cycles of its first claim. ``S`` is taken for this credit timing
with no barrier response waiting, which gives 24 cycles. Every request is
checked against the benches' response bound at ``Cr`` = 10 (6,111 cycles),
and the model and end checks run as usual.

On a copy of the RTL without the kept entry, a deliberate test bug outside
the product, 8 of 132 held picks had no room and 668 picks lacked room in
the 4,000 cycles. The bank-claim checks did not fire in that run. On
b515c58 the test passed with 118 held picks, none without room, 676 picks
without room, 371 claimed heads issued at most 12 cycles after their first
claim, and 339 integer ADDs and 2,359 FADDs answered. The worst integer ADD
was answered 204 cycles after its request.

Bench top_slow_mesh
~~~~~~~~~~~~~~~~~~~

This bench runs the unit with slow credit returns at the ports. In the
stream tests six one-word FADD streams are fed by six requesters per word
with windows of two, and a fifth of the FADDs are sent once more after their
answer. The streams sit on six banks (stream k on bank k) or all on bank 0.
Integer ADDs go to bank 0, to a 64-bit word of a line of their own from six
requesters and to the 32-bit word beside an FP32 stream word in its granule
from four. The ADDs are placed for 2,200 cycles, and the streams run for
``B + 300`` cycles beyond that, so an ADD that starved for as long as the
streams last would be answered after ``B``.

The mesh returns each ``m_rsp`` credit after a fixed or random delay, in two
tests also at most one every two cycles or only in six cycles of every
eight, and the bound is taken at the longest return that the pattern
allows. test_mixed_mesh_credit_random_30 runs 48 requesters with FADD,
integer and CAS128 operations, evicting misses, barrier operations and
snoops. The two home tests return ``m_hreq`` and ``m_snprsp`` credits 120
cycles after their flits, or 1 to 120, and snoop after every GRANT. Their
bound adds ``2L - 4`` cycles to the line work for the snoop answer's wait
for ``m_snprsp`` credits, and each snoop answer is held to
``64 + 9T + 2L - 4`` = 723 cycles. The home model counts ``L`` without the
cycles in which it waits for a snoop answer of the unit, as the
specification counts it. Late ``m_hreq`` credits lie outside the
assumptions of the Response bound, and the bound of these tests adds
nothing for them.

Every copy that reaches the unit must be answered, final or RETRY, within
the benches' response bound at the test's ``Cr``, and the model checks
every response, snoop answer, WRITEBACK and the final image.
``python3 dv/run_tests.py --bench top_slow_mesh -j 2`` passed all 17 tests
on b515c58 in 264 s:

.. list-table:: Results of top_slow_mesh
   :header-rows: 1
   :widths: 36 18 16 14 16

   * - Test
     - ``m_rsp`` credit delay
     - Worst response
     - Worst integer ADD
     - ``B`` of the bench
   * - test_one_bank_mesh_credit_10
     - 10
     - 265
     - 131
     - 6,111
   * - test_one_bank_mesh_credit_30
     - 30
     - 746
     - 382
     - 6,451
   * - test_one_bank_mesh_credit_100
     - 100
     - 2,211
     - 1,308
     - 7,641
   * - test_one_bank_mesh_credit_random_10
     - 1 to 10
     - 324
     - 133
     - 6,111
   * - test_one_bank_mesh_credit_random_30
     - 1 to 30
     - 496
     - 309
     - 6,451
   * - test_one_bank_mesh_credit_random_100
     - 1 to 100
     - 1,816
     - 978
     - 7,641
   * - test_six_banks_mesh_credit_10
     - 10
     - 317
     - 100
     - 6,111
   * - test_six_banks_mesh_credit_30
     - 30
     - 620
     - 382
     - 6,451
   * - test_six_banks_mesh_credit_100
     - 100
     - 2,142
     - 1,308
     - 7,641
   * - test_six_banks_mesh_credit_random_10
     - 1 to 10
     - 242
     - 78
     - 6,111
   * - test_six_banks_mesh_credit_random_30
     - 1 to 30
     - 501
     - 302
     - 6,451
   * - test_six_banks_mesh_credit_random_100
     - 1 to 100
     - 1,738
     - 949
     - 7,641
   * - test_one_bank_mesh_credit_every_other_cycle
     - 10, at most one every two cycles (bound at 17)
     - 317
     - 187
     - 6,230
   * - test_six_banks_mesh_credit_six_in_eight
     - 8, in six cycles of every eight (bound at 16)
     - 198
     - 69
     - 6,213
   * - test_mixed_mesh_credit_random_30
     - 1 to 30
     - 741 (BAR_ARRIVE)
     -
     - 6,451
   * - test_home_credits_latest
     - 1, home credits after 120
     - 1,222 (ADD)
     -
     - 13,595
   * - test_home_credits_random_slow_mesh
     - 1 to 10, home credits after 1 to 120
     - 770 (ADD)
     -
     - 13,663

Figures are in cycles. The worst integer ADD is below the worst FADD of the
same test in every stream test. In test_home_credits_latest the snoops were
answered within 244 cycles and the slowest WB_ACK came 371 cycles after its
WRITEBACK, because the home withholds it until the snoop answers of the
line, which wait for ``m_snprsp`` credits. In the random home test the
snoops were answered within 237 cycles, the slowest WB_ACK came after 275
cycles, and the slowest ACQUIRE_UNIQUE was granted after 121 cycles, 16 of
them with the home holding its queue for a snoop answer of the unit.

No test of this bench fails on the RTL without the four changes. All 17
passed there with the bound of that revision, and scratch runs beyond them,
which were not kept, did not reach a held pick without room at the ports.
top_held_room reaches it with denser streams and more integer requesters.

Bench top_fadd_race
~~~~~~~~~~~~~~~~~~~

This bench places requests, snoops and copies at fixed cycles around a FADD,
with the trials and the home latency of 24 cycles of ``top_pipeline``. Every
trial takes lines that no earlier trial touched, and every word of them is
set to 1.5 in the home image before the unit sees it, so each FADD (an
addend of 2.25) changes its word. The FADD word is in granule 2. The other
granule used is granule 5, and the other line of the same bank uses
granule 2 too. A CAS or CAS128 compares with the value that arrival order
leaves, so it passes only where it executes in that order. Responses are
checked against serial execution in arrival order as each trial ends, and
the usual end checks run at the end of each test.

Every snoop answer and WRITEBACK is checked as it leaves, with the cycles of
its first and last flit:

* it holds the line after a prefix of the serial order
* every operation answered on ``m_rsp`` before its first flit is in that
  prefix, because the operation ran while the unit held the line, and the line
  cannot come back before the answer is out (the home holds a new
  ACQUIRE_UNIQUE until the snoop is answered, and the unit waits for the
  WB_ACK of its WRITEBACK)
* no operation that arrived after its last flit is in it
* an answer without data stands for the clean line, so no write may be in
  its prefix

No requester sends an ACK flit of its own, so every planned flit leaves in
its planned cycle, and a case fails when one does not.

.. list-table:: Tests of top_fadd_race
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - test_fadd_then_op_hit, test_fadd_then_op_miss, test_fadd_then_op_fill
     - a FADD, then 1 to 8 cycles later ADD, LOAD, CAS, SWAP, FADD, CAS128
       (on the granule pair that holds the word) or MON_ARM from another
       requester, on the same granule, the other granule of the line or the
       same bank of another line, with the sizes alternating between 32 and
       64 bits. The FADD hits, misses, or is sent two cycles after the first
       GRANT beat of a LOAD miss of its line. A MON_ARM behind the FADD must
       get no WAKE from it, and a later ADD must wake it exactly once.
   * - test_fadd_then_snoop
     - CLEAN_INV and INV_RET_DIRTY 0 to 16 cycles after a FADD hit (also with
       a second FADD one cycle behind it), so also in the cycle of its
       response, 1 to 5 cycles after that response, and 0 to 16 cycles after
       the GRANT of a FADD miss. Exactly one answer,
       checked as above, so it carries the sum whenever the FADD's response
       left first.
   * - test_fadd_duplicate
     - a bit-exact copy 1 to 20 cycles after a FADD hit, at 1 to 40 cycles
       after a FADD miss, and 1 to 5 cycles after the response, on 32 and 64
       bits. A copy sent in or after the cycle of the response must be
       replayed with the same response, one sent earlier may be merged or
       replayed. A LOAD afterwards must see one add.
   * - test_fadd_then_eviction
     - a FADD on one line of a full set of clean lines, then misses of four
       new lines of the set 1 to 8 cycles later (up to four more when the
       line is still resident). The line's WRITEBACK must be dirty and carry
       the sum.
   * - test_arm_then_fadd
     - MON_ARM, then 1 to 8 cycles later a FADD on the armed word or on the
       other granule, on a held line, a missing line and a line just filled.
       Exactly one WAKE, after the FADD's flit.
   * - test_fadd_beside_scrub
     - the only resident line of the cache, scrubbed with SCRUB_INTERVAL 1
       and 4, gets a FADD while single flips go into every row of its set 0
       to 18 cycles after the FADD's flit. A LOAD afterwards must see the
       sum, because a scrub read between the response and the write would
       write the corrected old value back over it.

The requester model drops a queued resend when the final answer comes in,
and it does so ahead of the ``s_req`` arbiter in the same cycle. The test
queues a copy planned for the cycle of the response once more behind the
answer, so that cycle is reached as well.

All 795 cases of the eight tests pass on this RTL, where an FADD hit is
answered in cycle 13, and on the RTL before the answer from S10, where it was
answered in cycle 15 (``python3 dv/run_tests.py --bench top_fadd_race``, 95 s
on one core). On the earlier RTL a copy sent one cycle before the answer was
already replayed. A snoop sent in the cycle of the FADD's flit was answered
before the FADD, which then acquired the line again, and a snoop one cycle
later was answered with the sum.

Benches top_wb_turn, top_wb_snoop and top_wb_stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These benches turn writeback slots over in a full cache. ``top_wb_turn``
re-accesses a victim, ``top_wb_snoop`` snoops it, and ``top_wb_stream`` runs
random traffic. They are three benches so that ``dv/run_tests.py`` runs them
side by side on one model. Every test first makes all 256 ways dirty with one
ADD each, from eight requesters with windows of eight, so no request is
answered RETRY and the fill is the same after every reset. The home runs one
of two profiles:

.. list-table:: Home profiles
   :header-rows: 1
   :widths: 40 30 30

   * - Profile
     - GRANT beat 0 after the ACQUIRE_UNIQUE
     - WB_ACK after the last WRITEBACK beat
   * - fast GRANT, slow WB_ACK
     - 8 cycles
     - 300 cycles
   * - slow GRANT, fast WB_ACK
     - 160 cycles
     - 1 cycle

The sweep tests start each trial from reset. After the fill, eight misses go
to eight other sets in consecutive cycles, so their writebacks wait, and then
a miss goes to a fifth line of set 12. A calibration trial with nothing else
placed gives the victim of that miss and the cycle of its WRITEBACK. Each
trial then places one request or snoop on that victim, runs the end checks
and logs the cycles at which the home saw the victim's flits, relative to the
miss. Where the placed request pins the line before the victim pick, another
line of the set becomes the victim, and the log names it.

Every snoop answer and WRITEBACK of a test is checked against the serial
order that the end checks found for its line, with the rules of Bench
top_fadd_race. All four benches also check these rules of ``m_hreq``, which
the home model and the port rules leave out:

* no ACQUIRE_UNIQUE of a line while an earlier one is unanswered or parked
  after RETRY, and none for a line the home records as owned unless a snoop
  of it is open
* no first ACQUIRE_UNIQUE on the tag of a miss buffer whose acquire is
  unanswered or parked
* no WRITEBACK of a line while its ACQUIRE_UNIQUE is open

.. list-table:: Tests of top_wb_turn, top_wb_snoop and top_wb_stream
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``top_wb_turn``: test_victim_reaccess_fast_grant,
       test_victim_reaccess_slow_grant
     - an ADD to the victim every second cycle from the miss to just past the
       victim's WRITEBACK, and an ADD or a FADD 0 to 64 cycles after that
       WRITEBACK. When the victim is written back, its new ACQUIRE_UNIQUE must
       follow the WB_ACK of that WRITEBACK.
   * - ``top_wb_snoop``: test_victim_snoop_fast_grant,
       test_victim_snoop_slow_grant
     - a snoop of the victim every second cycle from the miss to the last
       cycle in which the home still owns it, and a snoop that the home sends
       as WRITEBACK beat 0 arrives and holds on ``s_snp`` 0 to 64 cycles, both
       snoop types. Exactly one answer. When the victim is also written back,
       the answer carries the WRITEBACK's data and dirty flag.
   * - ``top_wb_snoop``: test_victim_snoop_slot_turnover
     - the held snoop of the row above, held 16 to 250 cycles, while misses
       of 16 other sets start one a cycle after the WRITEBACK, so miss
       buffers and writeback slots turn over while the victim's slot waits
       for its WB_ACK, under both profiles. Checked as the row above.
   * - ``top_wb_stream``: test_poisoned_victims_fast_grant,
       test_poisoned_victims_slow_grant
     - home poison on one granule of two lines in each of 16 sets, double
       flips in bank 3 of every way of two of those sets, then 768 ADDs and
       FADDs from 32 requesters on eight lines in each of the 16 sets, with
       snoops. UNCORR_COUNT must be non-zero.
   * - ``top_wb_stream``: test_home_retry_fast_grant,
       test_home_retry_slow_grant
     - the same traffic with half of the first acquires answered RETRY and
       credited 20 to 80 cycles later, checked against the bound with RETRY.
       At least one credited resend must be seen.
   * - ``top_wb_stream``: test_miss_timeout_slow_wb_ack
     - the same traffic with MISS_TIMEOUT at 100 cycles, GRANT after 40 to
       160 cycles and WB_ACK after 400. A miss timeout must fire, and the
       late GRANTs must log no home-channel error.

The stream tests take ``L`` as the longest home answer seen at the ports,
counted as the specification counts it, and not less than the profile's
latencies. The response bound is not checked in test_miss_timeout_slow_wb_ack,
because the home breaks the bound's timeout assumption there on purpose.

All ten tests pass on this RTL and on the RTL before the cuts of the
writeback slot turn (``python3 dv/run_tests.py -j 2 --bench
top_wb_turn,top_wb_snoop,top_wb_stream``). The benches took 551 s, 620 s and
84 s on one core each, beside other runs. The figures below are from the RTL
before the cuts. With the cuts the calibration WRITEBACK leaves 60 cycles
after the miss with the fast GRANT and 51 with the slow one. In the
calibration trials the
victim's WRITEBACK left 57 cycles after the miss with the fast GRANT and 52
cycles after it with the slow one. An ADD or a snoop of that line sent up to
30 cycles (fast GRANT) or 28 cycles (slow GRANT) after the miss reached it
before the victim pick, and another line of the set was written back. From
there on the ADD waited, the new ACQUIRE_UNIQUE left 5 cycles after the
WB_ACK, and a snoop was answered from the writeback slot after the
WRITEBACK, with the WB_ACK held until the answer. No test reached a WRITEBACK
that the home discarded, which the bench ``top_model_cases`` reaches in
test_mc1_wb_discard.

Bench top_readout
~~~~~~~~~~~~~~~~~

Here the home answers at once: GRANT beat 1 two cycles after the
ACQUIRE_UNIQUE and WB_ACK one cycle after the last WRITEBACK beat, with no
snoops, no RETRY and ``MISS_TIMEOUT`` at 0. Sixty-four requesters with full
windows send 48 random integer atomics and LOADs each over 400 lines spread
evenly over a few sets, so the sets are always crowded and lines are yielded
and evicted all the time.

``B`` is computed from the ``L`` seen at the ports. We count ``L`` as the
specification does, from the ACQUIRE_UNIQUE to the second GRANT beat and from
the last WRITEBACK beat to WB_ACK, less the cycles in which the home had a
flit to send and no ``s_hgnt`` credit. Beats queue behind each other on
``s_hgnt``, so ``L`` comes to 36 to 40 cycles. Every request must be answered
within that ``B``, and the usual end checks run.

.. list-table:: Tests of top_readout
   :header-rows: 1
   :widths: 28 14 30 28

   * - Test
     - Sets, seed
     - Seen, read-out pick by slot index
     - Seen, read-outs in request order
   * - test_readout_crowded_sets
     - 32, seed 56
     - 5 requests over ``B`` = 3,406, worst 9,092 cycles
     - worst 439 cycles, ``B`` = 3,150
   * - test_readout_crowded_sets_sixteen
     - 16, seed 1
     - 4 requests over ``B`` = 3,342, worst 12,105 cycles
     - worst 431 cycles, ``B`` = 2,926

The first column of results is a deliberate test bug, a copy of the RTL
outside the product whose read-out pick takes the lowest writeback slot
first. There, in each test, the worst request found its line resident and
waited until the line's WRITEBACK left, which happened only once the miss
traffic died down. The product serves writeback read-outs in the order they
asked, and both tests pass. ``B`` here is computed with the terms of the
specification before the read-out wait ``V`` and the grant credit wait ``G``
were counted, which is far below the bound the specification now gives, so
the check is stricter than the specification. The seeds were
chosen from a scan of this stimulus outside the suite: at 32 sets seeds 51,
55 and 56 failed and seeds 30 to 41, 50, 52 to 54 and 57 to 61 passed, and at
16 sets seeds 1 to 4 failed and seed 5 passed. The figures come from
``python3 dv/run_tests.py --bench top_readout``, which took 48 s for both
tests.

``test_direct_writeback_snooped_at_once`` covers the direct writeback that
starts in the cycle the cache returns the victim line. Sixteen requesters
send 60 random integer atomics and LOADs each over 40 lines in four sets, so
most misses evict a dirty line that is asked for again soon. The home
answers GRANT at once and WB_ACK in the cycle after it has beat 1, snoops
the victim line when beat 0 of its WRITEBACK arrives, and snoops resident
lines at random (5% of cycles). The test checks:

* every snoop sent with beat 0 and answered with data carries the data and
  poison of the WRITEBACK it met,
* HOME_ERR_LOG is clear, so no WB_ACK found its slot not yet SENT,
* the usual end checks, which include one WRITEBACK per eviction at the home,
* at least 100 direct writebacks started in the data cycle, 50 answers of
  the first kind and 5 cycles in which snoop read-out data returned to the
  empty read-out queue while the writeback slot of the same number waited
  for its line.

A copy of the RTL outside the product that starts the early writeback on any
``ca_rdo_data_valid``, snoop data included, fails the test. This is a
deliberate test bug. With the checkers in place ``a_direct_start_at_head``
fires at 1,076 ns. Without it ``a_sent_after_beat1`` fires at 1,106 ns, and
without both the port checks stop the test in cycle 148, where the WRITEBACK
of tag 0 is sent again before its WB_ACK. On the product the test passes
with 167 direct writebacks started in the data cycle, 152 snoop answers
against their WRITEBACK and 34 snoop lines returned beside a waiting slot.

Bench top_pipeline
~~~~~~~~~~~~~~~~~~

This bench drives from the ports the cases in which a request decided one
cycle later, or a tag-state update seen one cycle late, would change an
outcome. Every flit and snoop is placed at a fixed cycle, and a case fails
when one did not leave in its planned cycle, so the offsets named below are
those seen on ``s_req`` and ``s_snp``. The misses of a trial have a home
latency of 24 cycles. Each trial works on lines that no earlier trial has
touched, so the home image is the value of the line when the trial starts,
and each response is compared at once with the serial execution of the
trial's requests in arrival order. The end checks then run as in every other
bench.

A test runs all its cases and logs one line per case, starting with
``PIPELINE`` and naming the case, then fails with the names of the failed
cases. A failure of one of the environment's own checks (a response that
differs from an earlier one, a response that no copy asked for) stops the
test and names the case it came from.

.. list-table:: Tests of top_pipeline
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - test_same_line_different_requesters
     - two requests to one line from two requesters 1 to 4 cycles apart (one
       word, a CAS whose compare value holds only in arrival order, SWAP then
       LOAD, both halves of a granule, two granules) and five runs of three or
       four, on a held line and on a missing one, which must be acquired once,
       and a CAS on a missing line sent from 4 cycles before to 12 cycles after
       the GRANT of the ADD whose miss it follows
   * - test_copy_behind_original
     - copies 1 to 4 cycles behind the original and a copy behind a copy, one
       with another requester's request between original and copy, one for a
       sequence above base
   * - test_ack_covers_previous_sequence
     - sequence 1 with ack 1 sent 1 to 4 cycles after sequence 0, while 0 is
       in flight (PROT_ERR_COUNT rises by one and 0 still replays), or while a
       copy of the DONE sequence 0 is replayed, by a request or an ACK flit,
       also with the replay held for want of ``m_rsp`` credits while
       sequence 1 is captured
   * - test_admission_tracker_full
     - 61 entries wait for two grants that the home node holds for 700
       cycles, then a burst of ten flits takes the last three entries and is
       answered RETRY after them, except a copy (merged), a bad opcode
       (PROTOCOL_ERROR) and BAR_QUERY (admitted, it takes no entry), and a
       second burst finds the tracker full
   * - test_admission_pool_reserve
     - 190 DONE sequences leave 66 entries free. A request above base must be
       admitted with 65 free and refused with 64. The same holds 1 to 4 cycles
       after an ACK that makes a refused sequence base or frees the 65th
       entry, and for a flit whose own ack does it.
   * - test_admission_pool_full
     - 254 DONE sequences, then the last two entries taken back to back, and a
       base request right after an ACK, or with its own ack, that frees one
       entry of the full pool
   * - test_snoop_offsets_around_request
     - a snoop of a held line from 3 cycles before to 15 cycles after an ADD,
       a CAS and a chain of four, a snoop 0 to 15 cycles after the GRANT of a
       missing line with two ADDs queued, and the snoop generator on two hot
       lines
   * - test_set_pressure_and_miss_bursts
     - 6 and 20 misses to distinct sets in consecutive cycles, 6 to a full
       set, 8 to one set with repeated lines, misses and hits alternating in a
       full set, each new line acquired once, and five hot lines in one set
       with ten misses to new lines of the set sent 1 to 7 cycles after a
       WRITEBACK or an ACQUIRE_UNIQUE of a hot line
   * - test_chain_end_meets_new_request
     - a chain of one, three or five operations on a held line, or of three on
       a missing one, and a request from another requester 4 cycles before to
       4 cycles after the last response of the chain (14 before for one
       chain), placed from a calibration trial of the same chain

The specification leaves some outcomes free, and the bench checks only what it
fixes:

* A copy on a held line two or more cycles behind its original may find the
  response captured already, so one or two identical responses are accepted.
  A copy one cycle behind, and every copy of a miss, must get no response of
  its own.
* The pool tests keep a model of the windows and the pool that handles each
  flit in arrival order and gives each flit's outcome. Where the unit differs,
  the model takes the unit's outcome, so the next case starts from the pool as
  the unit left it.
* A snoop must return the line after a prefix of the serial order that holds
  every operation answered before the snoop was sent and none that arrived
  after the answer. The hold count inside that range is free at the ports.
  The bench logs the prefix found at each offset, so runs before and after a
  pipeline change can be compared. On the RTL of this landing a snoop sent in
  the same cycle as a request returned the line with that request executed.
* When an entry frees relative to its response is not specified, so the
  tracker tests count free entries only while none can free.

test_admission_pool_full failed in two cases on the request stage that came
before the registered one. With no pool entry free, a request whose own ack
freed an entry was answered RETRY, and so was a base request that arrived one
cycle after an ACK flit that freed one, while the request after it took the
entry. The specification applies the ack of a flit before its admission and
handles flits in arrival order, so both must be admitted. The registered
request stage admits both, and the test passes and is no longer a known
failure. The bench takes about 80 s on one core.

Bench top_hazards
~~~~~~~~~~~~~~~~~

This bench sweeps a request, or a stream of them, across a read-out or a
fill of its line, one cycle at a time. Every stage of a request lies between
its flit on ``s_req`` and its response, which the hit-latency target puts at
most 14 cycles apart, and a read-out lies between the event that starts it
and the flit that carries its data. A request sent from 14 cycles before
that event up to that flit therefore meets the read-out in each of its own
stages. Each test first runs a calibration trial for the answer cycle, and
then logs one line starting ``HAZARD`` with its trials and failures.

.. list-table:: Tests of top_hazards
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - test_request_meets_snoop_readout
     - An ADD for an idle resident line swept across the snoop read-out of
       that line, with both snoop types. The ADD is answered once with its
       serial value, after a new GRANT when the snoop took the line without
       it, the snoop answer holds a prefix of the serial order, and the set
       still holds four lines afterwards.
   * - test_request_meets_yield_readout
     - An ADD for a line that yields its way to a waiting miss, swept across
       the yield read-out, with the same checks
   * - test_request_meets_snoop_readout_in_crowded_set
     - ADDs for the snooped line and for a fifth line of its set, the fifth
       one or two cycles ahead, swept across the snoop read-out while the
       other three ways wait for fills, with the same checks (TP1)
   * - test_snoop_and_resend_on_timed_out_acquire
     - A miss timeout answers six ADDs RETRY while their GRANT is in transit,
       and a snoop of the line and the six resends are swept across each
       other. The snoop is held until the fill and answers with the line
       after exactly four of the resent ADDs, within one ownership of the
       fill, and every resend is answered once with its serial value (TP6).
   * - test_retry_stream_on_last_usable_way
     - A stream of ADDs answered RETRY for the line in the last usable way of
       a set, while the tracker is full of ADDs that wait for that way, with
       its start swept across the end of the line's chain. The oldest waiting
       ADD is answered within one ownership of the way while the stream
       lasts, and every waiting ADD once it stops (TP2).
   * - test_retry_stream_on_timed_out_line
     - A miss timeout empties the chain of line X in the only usable way of
       its set, 64 ADDs on line Y fill the tracker, and a stream of ADDs on X
       answered RETRY starts from 8 cycles before to 2 after the expected
       fill. An ADD on Y is answered within one ownership of X's fill while
       the stream lasts (TP2).

The crowded-set test passes all 60 trials, and in 5 of them the snooped line
was acquired again ahead of the fifth line although the fifth line's ADD was
sent earlier. The interface specification frees the way for a waiting chain
when the read-out starts, a cycle that the ports do not show, so the test
logs that order and does not check it. The timed-out-line test passes its
11 trials, and test_retry_stream_on_last_usable_way its 31. In the older
stream test the entry that X frees is taken by a request of the stream,
which joins X's chain, so that test passes without either TP2 guard. The
design review gives the runs of these tests on copies without the TP1, TP2
and TP6 guards (Guard-removal runs of TP1, TP2, TP6, RT7 and the bank hold).
In short, the crowded-set test trips ``a_chain_way_unique`` without the LOST
of I3. The timed-out-line test fails all 11 trials on either TP2 copy, the
one without the rule that only an admitted request holds a chain and the one
with the I2 record veto of the victim pick restored.

Bench top_victim
~~~~~~~~~~~~~~~~

The victim pick of the tag stage takes a candidate chosen a cycle ahead and
refuses it on vetoes read from registers (design review, TP5, RT7, RT11 and
the table of the registered pipelines). The ports do not show the pick, so
this bench aims traffic at the cycles in which each veto applies, and cover
properties in the checker of rfa_cache show which ones a run reached. Each
veto named below has a cover ``c_veto_<name>`` that counts the cycles in which
a miss could otherwise be acknowledged and the veto holds, and most have
``c_veto_<name>_alone`` for the cycles in which no other veto holds.
``c_chain_end_after_yield_read`` counts the chain ends that the tag stage
drops after a yield read-out (RT7), ``c_scrub_dropped_for_miss`` the scrub
takes dropped because a miss names the set, and
``c_scrub_dropped_on_candidate`` those on the set's victim candidate (TP5). The checks of every test are the end checks of the environment and
the outcomes below, which follow from the Quarantine section of the interface
specification.

.. list-table:: Tests of top_victim
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - test_scan_meets_victim_pick
     - Four lines fill set 45, one double flip goes into bank 3 of every way,
       an ADD reads the flip in the first line only (POISONED) and hits on
       the other three make that line the least recently used. A miss to a
       fifth line of the set follows. Each trial starts from reset. A
       calibration trial without the miss finds the scan phase from the
       quarantined line's WRITEBACK one round after its quarantine, and the
       poisoning ADD is then placed 180 cycles ahead of a visit. Bisection
       finds the first send cycle of the miss at which the scan wins, and
       seven trials step one cycle at a time across it. Every trial must end
       in one of two ways: the miss took the marked line's way (that line is
       written back first and QUARANTINE_COUNT stays 0), or the scan
       quarantined it first (another resident line is written back first,
       QUARANTINE_COUNT is 1 and the marked line is written back once, a
       round later). The new line must not be written back within the two
       rounds watched, and the outcome must switch once along the steps.
   * - test_victim_pick_under_pressure (seeds 152 and 153)
     - 32 requesters send 150 random integer operations each to six lines in
       each of sets 8 to 23, with the home latency between 16 and 48 cycles,
       SCRUB_INTERVAL 1, a snoop of a resident line of those sets every 4 to
       24 cycles and, at cycle 1,500, a double flip in bank 5 of every way of
       sets 9, 14 and 19. QUARANTINE_COUNT must stay at most 3 for each
       flipped set.
   * - test_yield_readout_meets_chain_end
     - Three ways of a set wait for fills that the home node delays by 150
       cycles, and a miss to a fifth line presses for the resident line's
       way while a chain of one to six operations on it ends. 361 trials
       sweep the chain length, a gap of one or two cycles, the last
       operation (ADD, LOAD, FADD, CAS128), the arrival of the miss at every
       slot of the chain, a stream of ADDs on another set beside it, copies
       of answered requests from 2 to 6 other requesters sent 0 to 9 cycles
       after the chain's last operation (the unit replays them while it
       captures the chain's last response), and a snoop of the resident line
       from 2 cycles before to 6 after the last operation. Both a yield that
       emptied the chain and one that left work behind must be seen, and
       every replay must match its original.
   * - test_misses_to_set_with_one_usable_way
     - Three ways of set 40 are quarantined, then 12 requesters send 16 ADDs
       each to eight new lines of the set, with a snoop of a held new line
       every 20 to 60 cycles. QUARANTINE_COUNT must stay 3 and at most one of
       the new lines may be held at a time.
   * - test_victim_takes_way_after_fadd
     - In each of sets 34 to 49 a LOAD makes a clean resident line, three
       ways wait for fills that the home delays by 150 cycles, and one FADD
       (FP64 or FP32) on the resident line is followed 1 to 8 cycles later
       by a miss to a fifth line. The miss can take only the FADD's way, once
       the FADD's chain ends. Every resident line must be written back, and
       the end checks compare the home image with the serial replay.

The bench takes about 310 s on one core under a load of about 15. The counts
below are from one run of the whole bench, and the split of
``c_veto_unusable`` from runs of single tests.
test_misses_to_set_with_one_usable_way was written for the ``er_quarantine``
veto, which has since been removed, and hits none of the covers named here.

.. list-table:: Cases reached by top_victim, with covers hit in one run
   :header-rows: 1
   :widths: 28 22 12 38

   * - Case
     - Test
     - Cover hits
     - On a copy without the guard
   * - RT11, a miss picked in the cycle the scan asks to quarantine the
       candidate (``c_veto_scan``)
     - test_scan_meets_victim_pick
     - 2, both alone
     - ``a_victim_not_quarantine_due`` fired
   * - RT11, a miss picked in the cycle after the request, before
       ``er_quarantine`` shows it (``c_veto_qrt_request``)
     - test_scan_meets_victim_pick
     - 4, all alone
     - ``a_victim_not_quarantine_due`` fired
   * - the snoop take of the cycle before (``c_veto_snoop_taken``)
     - test_victim_pick_under_pressure
     - 5, 3 alone
     - ``a_victim_not_held`` fired (seed 152)
   * - RT7, a chain end in the cycle after a yield read-out of its way
       (``c_chain_end_after_yield_read``)
     - test_yield_readout_meets_chain_end, in the trials with replays
     - 8
     - nothing fired and the test passed, also with ``a_chain_way_pinned``.
       As read from the RTL, the way freed by the read-out is offered to a
       pick only from the cycle after (RT10), when the stale end's record is
       applied ahead of the pick, so the end clears no new pin. An earlier
       pick needs another way of the set to become usable after the yield
       was taken, which no test reaches and no proof covers, so the drop
       stays in the RTL.
   * - a low ``ca_set_usable`` (``c_veto_unusable``)
     - test_yield_readout_meets_chain_end, test_victim_pick_under_pressure
     - 76, 13 alone (70 and 9 in the first test, 6 and 4 in the second)
     - ``a_pinned_keeps_ownership`` fired in the pressure test (seed 152)
   * - TP5, a scrub take dropped on the candidate way because a miss names
       its set (``c_scrub_dropped_on_candidate``)
     - test_victim_pick_under_pressure
     - 1 (15 for any way of such a set)
     - with the scrub vetoes of the pick removed as dead logic, a copy
       without the recheck at the take trips ``a_scrub_not_on_miss_set``
       (seed 152), and ``a_pinned_keeps_ownership`` when that assertion is
       left out of the copy as well

The pick had vetoes for a quarantined way, a scrub start or a read-out
accept of its cycle or the one before, and a yield take of its cycle, which
neither this bench nor ``rfa_cache`` could reach except beside a low
``ca_set_usable``. cache_tags_prove now shows that none of these ever names
the candidate that a pick takes, and the vetoes and their covers were
removed (design review, the table of the registered pipelines). The checker
of rfa_cache asserts in every bench that the pick takes none of these ways
(``a_pick_not_quarantined``, ``a_pick_not_on_scrub_start``,
``a_pick_not_on_accept``, ``a_pick_not_on_yield_take``), and the checker
bound to rfa_top asserts the rules the proof assumes
(``a_quarantine_requested``, ``a_scrub_not_on_miss_set``,
``a_miss_shown_before``). The yield take record veto stays. The 361 trials
of test_yield_readout_meets_chain_end did not reach it, and
``rfa_cache::yield_take_then_victim_pick`` reaches it alone.

Each guard removal was run on a copy of ``rtl`` and ``dv`` outside the
repository, with only that guard taken out of ``rfa_cache_victim.v`` or
``rfa_cache_issue.v`` or ``rfa_cache_update.v`` (two guards in the two TP5
copies that name two). The
copy's bench was built with ``--relative`` and seeded from the unchanged
model, and only the test that reached the case was run. The copy without the
recheck at the take was also run with coverage, for the count above. A fired assertion stops the simulator, so in the pressure runs seed 153
did not run after seed 152 failed. The unit tests were run on copies of the
whole tree outside the repository, with one veto removed from
``rfa_cache_victim.v`` in each, and the copies without the quarantine,
same-cycle yield and read-out accept vetoes were also run with the whole
``rfa_cache`` bench. Those vetoes are now gone from the RTL, and the TP5
copy without the recheck at the take was run again on the RTL without them
(seed 152 of the pressure test, once with ``a_scrub_not_on_miss_set`` and
once without it). Since the removal, ``rfa_cache``, ``top_victim``,
``top_tagstage``, ``top_snoop``, ``top_basic``, ``top_reach``,
``top_scrub``, ``top_edges``, ``top_faults``, ``top_hazards`` and
``top_faults_seed2`` pass (88 tests), with the new assertions bound. The
other benches were not run on it.

Cover points
------------

Every bench writes ``coverage_<bench>.xml`` to its build folder and logs one
summary line beginning ``COVERAGE``. ``make coverage`` merges the files of
every bench, so a bin is covered when any bench hits it, as the Coverage
note describes.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 25 75

   * - Cover point
     - Bins
   * - ``rfa.op_size_hit``
     - each integer opcode and FADD at 32 and 64 bits, CAS failing, CAS128, each
       on a hit and on a miss (a hit is a request whose line the home node
       recorded as owned when the request arrived)
   * - ``rfa.status``
     - OK, CMP_FAIL, POISONED, RETRY, PROTOCOL_ERROR
   * - ``rfa.flow``
     - merge, replay, RETRY, home RETRY, resend, SYNC on each of the three
       channels, WAKE, RELEASE, late WRITEBACK, withheld WB_ACK
   * - ``rfa.snoop_crossing``
     - both snoop types sent to a line with queued work, with its grant still
       queued at the home, or idle, and both types crossed by a WRITEBACK of
       the line (one that reaches the home while the snoop is open or after
       the snoop moved the line on)
   * - ``rfa.snoop_result``
     - both snoop types answered with and without data
   * - ``rfa.corner``
     - the five corner cases of the requirements

The corner bins are judged at the ports. A snoop between the read and the
write of an atomic is counted when a snoop is sent while an accepted atomic on
its line is unanswered. The other four are counted from the responses and
from the test that set them up.

Mutants
-------

``dv/mutants/mutants.csv`` holds one-line RTL faults, each with its old and
new text, the test that must catch it and its result. ``draw_mutants.py``
draws the lines with shuf and picks each fault from a fixed list of
operators. Each draw's command and seed are kept in ``dv/mutants/draws.txt``,
and a new draw only adds rows and skips lines already in the table. The table
is committed before its rows are run.

``run_mutants.py`` applies each row to a copy of the tree and runs the one
test the row names. A row is killed when that test fails in simulation, the
cycle watchdog included, and passes on the unchanged tree. A build error or
a wall-clock time-out is no kill. The unchanged verdicts come from one run of
the named tests on an unchanged copy, which also builds the unchanged models.
A row whose test is ``eqy::<name>`` is instead proved equivalent by eqy with
``dv/mutants/eqy/<name>.eqy``, which compares the unchanged and the mutated
file. ``make mutants`` runs the rows of the units listed in
``dv/mutants/units_in_ci.txt``, ``MUTANT_JOBS`` rows at a time (default the
number of cores).

A row is applied at its line, or at the nearest line with the same text when
edits have moved it. A text such as ``if (!rst_n) begin`` occurs several
times in a file, so the nearest copy can be another statement. We therefore
bring the line numbers up to date after RTL changes and check that each row
still lands on the statement it was drawn on. Rows 19 and 20 had drifted onto
other reset blocks (the registered miss-buffer flags in ``rfa_coh_mb.v``, and
the SYNC counters of ``rfa_link_rx.v``, which only the ingress instance
builds). They now point at the miss-buffer state reset and the credit return
register reset that they were drawn on.

A mutant's model is built from a copy of the unchanged model of its bench.
Both are verilated with source paths relative to the repository root, so a
generated file that the fault does not touch is the same byte for byte. The
runner gives such files back their old times, and make compiles only the files
that the fault changed. Of the 41 files generated for ``rfa_top``, row 10
changed three and row 11 one. A full build of the ``rfa_top`` model takes
about 170 s of CPU.

``make mutants MUTANT_JOBS=2`` took 904 s of wall-clock time on the shared
8-core machine, under a load average of about 15 from layouts beside it. The
unchanged models and the 21 tests that the rows name took 160 s. Each
simulated row then took 6 to 41 s, build and test together, except row 23,
which took 131 s because it removes the FP generate block and so changes most
of the generated files. The eqy proofs took 104 s for row 25 and 261 s for
row 44. In the ``make ci`` of 453120f, with eight rows at a time beside
layouts, rows 1 to 43 and 45 gave the results below in 719 s, and row 44
was reported as a gone line, because its old text was not a whole line. It
was then fixed and proved on its own (see below).

Rows 46 to 55 took 120 s of wall-clock time with
``run_mutants.py --ids 46,47,48,49,50,51,52,53,54,55 -j 2`` on the shared
8-core machine, under a load average of 7 to 10. The four unchanged unit
models and the nine tests that the rows name took 71 s, and each row 6 to
12 s. In ``make mutants`` the ``rfa_cache`` and ``rfa_request`` models are
already built for other rows, so the new cost there is the ``rfa_coh`` and
``rfa_link_rx`` models and the ten rows.

.. list-table:: Mutant results
   :header-rows: 1
   :widths: 14 14 72

   * - Rows
     - Units
     - Result
   * - 1 to 4, 31, 35, 36
     - rfa_tracker
     - killed by the unit bench ``rfa_tracker``
   * - 5 to 7, 9
     - rfa_cache
     - killed by the unit bench ``rfa_cache``
   * - 43, 45
     - rfa_cache
     - killed by the unit bench ``rfa_cache``. Row 43 lets the pseudo-LRU
       walk of the victim candidate step into a half with no allowed way, and
       ``victim_choice`` sees way 1 where way 2 is due. Row 45 resets every
       snoop-wait bit to one, so every way looks as if a snoop had met its
       acquire. A lookup on a way whose fill is due reports HELD instead of
       PEND, and ``miss_fill_hit`` fails at its first lookup.
   * - 44
     - rfa_cache
     - proved equivalent by ``eqy::rfa_cache_tags_keep`` at two sets
   * - 10, 11, 16, 18 to 20, 22, 24, 29, 32 to 34
     - ingress, dedupe, resp, coh, alu, regs
     - killed by ``top_basic``
   * - 37 to 39, 41, 42
     - rfa_dedupe, rfa_ingress
     - killed by the unit bench ``rfa_request``
   * - 40
     - rfa_dedupe
     - killed by ``rfa_request::ack_flit_hold_released_behind``, which was
       added for it. An ACK flit whose sequence names a DONE slot holds that
       slot's entry until I3, and the flit one or two behind releases it. With
       the fault the entry is freed at the I3 drop but not counted, so
       ``a_free_count`` fails.
   * - 17
     - rfa_resp
     - killed by ``top_cases::test_dr7_timeout_late_grant``
   * - 21
     - rfa_coh
     - killed by ``top_snoop::test_snoop_miss_answered_without_data``. With
       the fault, a snoop that misses is answered with the data flag set and
       two beats of stale data.
   * - 23, 26
     - rfa_alu, rfa_sync
     - killed by ``top_sync``
   * - 25
     - rfa_alu
     - proved equivalent by ``eqy::rfa_alu_min``
   * - 8, 14
     - rfa_cache, rfa_dedupe
     - waived, reasons in ``dv/mutants/waivers.txt``. Each fault makes a
       loop that never ends and hangs the simulation at time zero.
   * - 27, 28, 30
     - rfa_sync, rfa_err, rfa_regs
     - killed by ``top_edges`` (``test_err_log_every_ram`` for 27 and 28,
       ``test_home_channel_errors`` for 30)
   * - 46, 47
     - rfa_coh
     - killed by the unit bench ``rfa_coh``. Row 46 queues a yield's slot
       at every place but its own, and ``a_order_matches_requests`` fires
       in ``snoop_in_yield_take_cycle``. Row 47 stops clearing the
       writeback wait while the queue is empty, and ``a_wb_rdo_due`` fires
       in ``snoop_stream_results``.
   * - 48
     - rfa_coh
     - killed by ``rfa_coh::writeback_turn_after_snoop_readouts``, which
       was added for it (below)
   * - 49, 50
     - rfa_ingress
     - killed by ``rfa_link_rx::test_request_after_sync_that_fills``
   * - 51, 53
     - rfa_cache
     - killed by the unit bench ``rfa_cache`` (``fill_under_stream`` and
       ``scrub_wait_bounded_under_stream``)
   * - 52
     - rfa_cache
     - killed by ``rfa_cache::free_fill_claims_no_slot``, which was added
       for it (below)
   * - 54, 55
     - rfa_dedupe
     - killed by the unit bench ``rfa_request``, where ``a_free_count``
       fires (``random_few_requesters`` for 54,
       ``ack_covers_sequence_ahead`` for 55)

Rows 1 to 30 were drawn unit by unit, 12 of them in control logic. Rows 31 to
36 were drawn across the units from control logic only. Rows 12 (rfa_ingress),
13 and 15 (rfa_dedupe) left the table when the registered request stage
removed their lines. That left rfa_dedupe with one running row, so rows 37 to
40 were drawn from ``rfa_dedupe.v`` and rows 41 and 42 from ``rfa_ingress.v``,
half of them control. They name the unit bench ``rfa_request``, which runs
both units, and the table was committed with them before they ran.

Rows 1 to 42 left the tag stage without a row, so rows 43 to 45 were drawn
in one draw from ``rfa_cache_tags.v``, ``rfa_cache_victim.v`` and
``rfa_cache_yield.v``, with the seed ``tag-stage``, against the unit bench
``rfa_cache``. The drawer's rule gave two control rows and one data row, out
of 39 control and 77 data lines, and the table was committed with them before
they ran. The rows landed on the pseudo-LRU walk of the victim candidate, the
keep flag of a pressure yield and the reset of the snoop-wait bits. None of
them is a veto of the victim pick (the snoop take register, the quarantine
request register, the scan pointer on a marked candidate, the compare with
``co_snp_line`` and ``er_quarantine``), so those vetoes still have no mutant.
The lookup, match and update modules were not in the draw.

The read-out order of ``rfa_coh_rdo.v``, the SYNC hold of ``rfa_link_rx.v``,
the claim block of ``rfa_cache_issue.v`` and the late free of ``rfa_dedupe.v``
were changed after rows 1 to 45 were drawn, so rows 46 to 55 were drawn from
those changes alone. Each file was drawn on its own with a line range, which
``draw_mutants.py`` takes as ``path:first-last``, and with ``--wires``,
because most of the changed logic sits in wire declarations with an
assignment, which the drawer otherwise skips. The ranges, kept with each
command in ``draws.txt``, cover the read-out queue and the writeback wait, the
SYNC limits, the hold and the credit decision, the claim block with the far
scrub reservation, and the count test of the pool release with the late free.
Each draw names the cheapest bench that reaches its lines, and the
ingress rows of ``rfa_link_rx.v`` name the bench of the s_req receiver. The
drawer's rule gave six control rows and four data rows, and the table was
committed with them before they ran.

Two rows survived their benches at first:

- Row 48 stops the writeback wait counter, so a victim read-out never gets
  its turn and waits for as long as snoop read-outs keep coming.
  ``a_wb_rdo_due`` reads that counter and so cannot see it.
  ``writeback_turn_after_snoop_readouts`` holds a snoop read-out in the
  register for more than 64 cycles while three more snoop slots and a
  victim ask, and it expects the victim to be loaded next.
- Row 52 lets a fill claim its banks whenever it is presented again, also
  when it is chosen at once, and the wasted claim closes an atomic slot.
  ``free_fill_claims_no_slot`` fills a line into an idle cache and expects
  each beat to close the read limit of its four banks once, with no write
  limit closed. With the fault the beat-0 banks close a second time.

A fault that fires an assertion stops the simulator, and every later test
of the bench then fails as well. The runner lists those tests among the
killers. Each of rows 46 to 55 therefore names one test that fails on its
own with the fault, and each was run again with that test alone.

The table now holds 52 rows, 28 of them control and 24 data. A unit joins
``make mutants`` when every row of it is killed, proved or waived. All ten
units are in. In the last ``make mutants``, which had rows 1 to 45, 38 of
the 42 rows were killed, two were proved equivalent and two were waived,
with no survivor. Rows 46 to 55 were run on their own and are all killed.

Row 25 changes a constant of the build without CAS128. In that build the
stage-9 CAS128 flag is tied to zero where it is used, so nothing reads
``s9_old_row1``. The eqy set-up leaves that one net out of the match and
proves every other net of rfa_alu equal, registers and outputs included,
with no assumption about reset.

Row 44 survived every test of the ``rfa_cache`` bench. It makes the keep
flag of a pressure yield ignore the chain pin in the cycle the yield is
loaded. A pressure yield loads only when the way record, with the update
records of that cycle applied, has its chain pin set. The flag reads the
chain pin before the victim pick, which is that same bit with the lookup pin
of I3 ORed in, so the flag cannot change. In later cycles the flag of an
open pressure yield still reads the chain pin, because ``keep_open`` passes
``yield_evict_reg``, which is low for a pressure yield. The eqy set-up
flattens the tag stage and leaves the chain pin before the pick, the
next-state chain pin and the press decode out of the match. The keep
register is then compared in one partition with the way records behind it,
and every matched net is proved equal, registers and outputs included, with
no assumption about reset. It runs at two sets instead of 64, because eqy
makes a partition of every matched bit, and a run by hand at four sets came
close to the 900 s time-out that the runner then gave a proof. We also ran the set-up by hand on
a fault that makes the open yield ignore the chain pin, and eqy failed the
partition of the keep register, so the nomatch list does not hide that
flag.

The 261 s proof and the run by hand were made while the flag read the next
state after the pick. When the flag was moved ahead of the pick, row 44 was
pointed at the new line of the same fault, and its old and new text at the
whole line, because the runner matches whole lines and otherwise reports the
line as gone. On that RTL ``run_mutants.py --ids 44`` proves it in 810 s on
the loaded 8-core machine, and the ``make ci`` of eb8920e, on two cores,
proves it in 172 s, with the other rows as in the table. A proof now gets twice the time limit of a bench
(1,800 s at the default), because a proof cut short fails the run.

CI
--

``make ci`` runs every check in one make of ``JOBS`` jobs (default the
number of cores): the test run, the mutants, the proofs, lint and
elaboration. The bench runner, the mutant runner and the proof sub-make each
take one of make's job tokens for every task past their first, so the long
proofs and the mutant rows overlap the benches and no more than ``JOBS``
tasks run at once. That keeps the wall-clock limits of the proofs and the
benches safe on a two-core machine. A second round then judges the one test
run for ``make test`` and ``make coverage``. It runs even when the first
failed, and ``make ci`` fails at the end if any target failed. In the test
run every distinct model is built before any bench starts, and the benches
then start longest first, as ranked by their ``timeout_s``.

A test that fails for a known reason is listed in ``dv/known_failures.txt``
with a regular expression for its failure message and the reason. The report
of ``make test`` takes a failed test as known only when it is listed and its
message, read from the bench's ``results.xml``, matches. A listed test that
fails with another message fails ``make test``. A bench whose simulator
stops (an assertion, a crash) fails ``make test`` in every case, because the
tests after the stop do not run and cocotb scores them with ``SimFailure``.
A listed test that passes is reported as listed but passing.

Not covered yet
---------------

* The DR5 variant with three quarantined ways runs in
  test_three_quarantined_ways and test_quarantine_keeps_last_way, but the wait
  of each line for the last way is not measured against a bound.
* A snoop with a bad type cannot be sent, because both codes of the one-bit
  type field are defined.
* A copy that arrives while its request is in the unit may be merged or
  replayed, and the ports do not show which. The response count allows it one
  answer or none, so a merge answered twice passes unless the responses then
  outnumber the copies.
* The writeback slots get only check-bit flips (``test_err_log_every_ram``),
  so their data-bit syndromes are not checked.
* The yield take record veto of the victim pick is reached by no top-level
  test, only by ``rfa_cache::yield_take_then_victim_pick``. The vetoes of a
  quarantined way, a scrub start, a read-out accept and a same-cycle yield
  take were proved dead in the tag-stage proof and removed, and that proof
  rests on three rules of other units that only the top-level benches
  assert. ``top_reach::test_quarantine_ways_together`` and
  ``top_edges::test_quarantine_last_way_refused`` pass without the RT11 fix,
  and ``top_victim::test_scan_meets_victim_pick`` reaches both RT11 meetings.
* Several errors found in one cycle, and the pick among them in ERR_LOG, are
  not tested.
* The tracker operand and pool rows in ERR_LOG_ROW are only checked to be in
  range (and equal for one stored response), because the entry a request
  takes is not seen at the ports.
* A barrier operation whose accepted copy is ambiguous (a RETRY lost on
  ``m_rsp``) is placed at its first candidate only. The barrier test with
  drops keeps the barrier queue short, so no barrier operation is retried.
* The end check fails on a RELEASE event received twice, so no test releases
  one barrier generation twice, which a run past 256 generations would do.
* The random double flips are judged only where they reached data (a
  POISONED response or a poisoned granule in the home image). A flip in a row
  that was rewritten, or in a clean line invalidated by CLEAN_INV, leaves no
  trace, so UNCORR_COUNT is checked as at least that number, not equal to the
  flips made. CORR_COUNT is only checked to be non-zero, because a single flip
  can be read more than once before it is rewritten, or never. That every
  single flip was corrected is judged from the replay and the final image.
* A double flip in a writeback slot whose beat already carried poison leaves
  no trace at the ports, so test_random_double_flips bounds UNCORR_COUNT from
  above by those beats instead of checking it exactly. Operand and slot flips
  that a write covered before any read are not seen at all, and the operand
  rows are picked without knowing which entry a request holds.
* The response bound is not checked in ``top_faults_seed1`` to
  ``top_faults_seed8``, because the home node answers RETRY there.
* The SRAM injection port of the RAM wrappers has no written rule for a flip
  and a write to the same row in one cycle. The tests assume the write is
  kept.
* Flips that pile up in one row between rewrites (three or more) are beyond
  what SECDED can correct or detect, so the fault tests put at most one flip
  pending in a row at a time. Stacked flips are out of scope.
* The bench ``top_pipeline`` sees no internal cycle, so it does not show that
  each one-cycle window of the request and tag stages is hit. Its offsets
  are taken at the ports, from a calibrated chain end, a GRANT or a
  WRITEBACK.
* The tracker limit is not combined with the pool limits, and no barrier
  operation is sent at a pool limit.
* ``top_fadd_race::test_fadd_beside_scrub`` cannot show at the ports that a
  scrub read fell between a FADD's response and its write. It only sweeps the
  flips across that window and checks the sum afterwards.
* The victim sweeps of ``top_wb_turn`` and ``top_wb_snoop`` place their
  stimulus by the cycles of one calibration trial, for one victim in one set.
  The victim pick itself is not seen at the ports, so its cycle is taken as
  the first offset at which the placed request no longer changes the victim.
* In ``test_mc20_snoop_veto`` the snoop read-out and a victim read-out of
  the clean line carry the same data, so the ports cannot count the
  read-outs. The test checks one snoop answer and at most one WRITEBACK with
  the same data, and the count is left to the bound checkers.
* The chain slot rule of 68 cycles after the last response (interface
  specification, Sequence window and duplicates) is checked only through the
  end wait of the unit bench ``rfa_tracker``. No top-level test reaches a
  RETRY for a taken chain slot while tracker entries are free, and no
  stimulus reaches the 63 passes of the end pick.
* The cycle figures of ``S``, ``O`` and the immediate wait are checked by
  the unit benches of rfa_resp for the credit delays their mesh model used,
  and by no assertion. The top-level benches check ``B`` only.
* The wait of a first acquire at the head of its queue is asserted only
  while ``m_hreq`` credits come back in the cycle after their flits. No
  bench measures ``Q`` at the ports.

Specification trace
-------------------

We traced the corner cases and invariants of the requirements, and the rules
of the interface specification that can be seen at the ports, to the
top-level tests that reach them. The mapping was made by reading the stimulus
and checks of each test, not from coverage data. A rule held by an
environment check (link models, home model, requester models, the end
checks) is reached in every bench, and the table names the directed tests
as well. Where no top-level test reached a rule, we wrote one in the benches
``top_trace`` and ``top_trace_credits``. The column "Given in" names a section
of the interface specification, or a part of the requirements.

Bench top_trace
~~~~~~~~~~~~~~~

``top_trace`` runs on the default build. Its tests read the logs of the port
rules (see Link models), which the environment of every bench checks in every
cycle.

``top_trace_credits`` builds ``rfa_top`` with ``RSP_CREDITS`` 3,
``EVT_CREDITS`` 2, ``HREQ_CREDITS`` 2 and ``SNPRSP_CREDITS`` 2, and runs the
credit-count test and the mixed traffic of ``top_trace`` on it. The two
benches take about a minute on one core, plus one model build for the
second.

.. list-table:: Tests of top_trace and top_trace_credits
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and check
   * - test_dirty_flag_equal_value_writes
     - ADD of 0, AND with all ones, SWAP and passing CAS of the value held and
       SMIN with the largest value each make the line dirty (CLEAN_INV answered
       with data and the dirty flag). LOAD, MON_ARM, a failing CAS and an ADD
       on a poisoned granule leave it clean, and so does a new GRANT after a
       snoop. Four misses into a full set, one at a time, each write back one
       victim whose dirty flag matches and whose tag is that of the evicting
       ACQUIRE_UNIQUE.
   * - test_duplicate_fields_not_compared
     - copies of a DONE sequence with another operand, opcode, size, a
       misaligned address or a barrier opcode are each replayed with the
       stored response, and three changed copies of a request in flight on a
       miss are merged (one response). PROT_ERR_COUNT does not move.
   * - test_ack_applied_every_outcome
     - a flit outside the window whose ack covers an IN_FLIGHT slot counts
       twice in PROT_ERR_COUNT. Ack 10 over eight DONE slots counts once and
       moves base to 8. Stale acks count nothing. The ack of a flit answered
       PROTOCOL_ERROR for its opcode releases DONE slots, and its sequence is
       then NEW.
   * - test_miss_timeout_timing
     - with MISS_TIMEOUT 300, RETRY answers must come 301 to 364 cycles after
       the ACQUIRE_UNIQUE they time, or after the resend that follows
       CREDIT_GRANT (307 to 311 were seen). Resends after a late fill of an empty chain hit, resends
       before the late grant join the kept chain, and neither sends a second
       acquire. MISS_TIMEOUT 0 holds a grant for 1,500 cycles with no RETRY
       and no cause.
   * - test_miss_timeout_while_parked
     - with MISS_TIMEOUT 300, the home node answers RETRY at once and sends
       the CREDIT_GRANT 600 cycles later. The waiting entries must be answered
       RETRY 301 to 364 cycles after the ACQUIRE_UNIQUE (307 to 311 were
       seen), before the credited resend. Their resends join the parked chain and complete after the
       credited grant with no second RETRY and no second MISS_TIMEOUT cause.
   * - test_miss_timeout_once_per_allocation
     - with MISS_TIMEOUT 300, a miss times out before the home node answers
       it RETRY. After the CREDIT_GRANT the acquire is resent, and its grant
       comes 624 cycles later. The resends of the three entries answered RETRY,
       and a new request that links behind the credited resend, get no RETRY.
       The MISS_TIMEOUT cause is not set again after its clear, and
       RETRY_COUNT reads 3.
   * - test_replay_survives_slot_reuse
     - with ``m_rsp`` stalled, a replay of sequence 0 waits while sequence 8
       with ack 1 (or an ACK flit, then sequence 8) releases slot 0 and takes
       it again. The replay carries the stored response and sequence 8 its
       own.
   * - test_queued_replay_keeps_entry_in_full_pool
     - the pool is filled to its last entry (a base request then gets RETRY).
       With ``m_rsp`` stalled, a replay waits while the flit behind it
       releases its slot and asks for an entry. The replay must carry the
       stored response.
   * - test_sync_idle_interval
     - with SYNC_IDLE 48, a dropped response and a dropped first SYNC on
       ``m_rsp``, and the same on ``m_evt``, each give two SYNC flits 49
       cycles apart. SYNC_IDLE 0 sends none for 384 cycles with a credit
       missing, and setting it again sends one.
   * - test_request_parity_drops
     - eight flits and the SYNC after them arrive with bad parity.
       REQ_PAR_DROPS reads 9, nothing is answered, no credit comes back, the
       REQ_PARITY cause is set and drives ``irq`` only once enabled, and the
       next SYNC returns the credits.
   * - test_sync_read_as_request_with_credits_owed_below_eight
     - after eight lost flits, a SYNC that two flips turn into an ADD is
       answered PROTOCOL_ERROR for rid 0 (its count is outside the window),
       REQ_PAR_DROPS stays 0, and after the next SYNC the mesh holds exactly
       eight credits.
   * - test_overfill_sets_req_parity
     - a SYNC read as an ADD while the input buffer holds all eight flits is
       dropped as an overfill, REQ_PAR_DROPS reads 1 and the REQ_PARITY
       cause is set
   * - test_monitor_arm_rules
     - an ADD of 0 wakes, a second arm replaces the first line, a POISONED
       MON_ARM keeps the monitor as it was, two wakes while ``m_evt`` has no
       credit give one WAKE, a re-arm keeps a queued WAKE, an eviction
       wakes, and a monitor armed before reset does not wake after it.
   * - test_barrier_walk_stage_and_queue
     - BAR_STAGE during the walk gets PSLVERR and is dropped, WALK_DONE is
       read 258 cycles after reset, a second staging write before the
       release replaces the first, and two writes back to back give PSLVERR
       for the second (STAGE_BUSY) with the first value kept. Five arrivals
       in consecutive cycles are all admitted, and of 24 some get RETRY (7
       in our run).
   * - test_register_access_rules
     - every transfer has one wait state. PADDR[1:0], PSTRB and PPROT are
       ignored, writes to BUILD, QUARANTINE_COUNT, BAR_STATUS and
       ERR_LOG_ROW change nothing and get no PSLVERR, writing 0 to
       HOME_ERR_LOG.VALID changes nothing, and bits above the causes of
       IRQ_STATUS are not written.
   * - test_scrub_interval_rate
     - every way holds an idle line with a single flip. With SCRUB_EN set
       and SCRUB_INTERVAL 0, CORR_COUNT stays 0 for 2,000 cycles. With 16,
       CORR_COUNT, read back to back, is never more than one ahead of one
       line per 16 cycles and reaches 256 within one pass. No flit leaves
       the unit.
   * - test_quarantine_and_registers_cleared_by_reset
     - a way is quarantined after a double flip, the RW registers are
       written, and after reset every register reads its reset value and
       four lines of the set are held at once with no WRITEBACK.
   * - test_every_opcode_on_poisoned_granule
     - every opcode at both sizes and on both halves of a poisoned granule,
       and CAS128 with only its second granule poisoned, answer POISONED
       with value 0. Neighbours execute, and the snoop answer carries the
       poison bit of that granule alone.
   * - test_unused_fields_ignored
     - random bits in the operand bits each opcode ignores, in the seq,
       size, address and operand of ACK flits, and in the beat, data and
       poison of RETRY, CREDIT_GRANT and WB_ACK, under traffic with home
       RETRY. Every check of the environment holds and neither HOME_ERR nor
       PROT_ERR is set.
   * - test_snooped_line_not_written_back
     - an idle dirty line and a line held for eight queued ADDs are answered
       to snoops from the cache, and their sets are then filled. No WRITEBACK
       of either line may come between a snoop answer and its next GRANT.
   * - test_poison_cleared_by_new_grant
     - SWAPs on a home-poisoned granule stay POISONED while the unit holds
       the line. Once the home node has repaired the granule, the next GRANT
       brings it clean, a SWAP returns the repaired value and the snoop
       answer carries no poison.
   * - test_initial_credit_counts, test_credit_parameters
     - with no credit returned, ``m_rsp``, ``m_evt``, ``m_hreq`` and
       ``m_snprsp`` each send exactly their initial credit count, on the
       default build and on the small one
   * - test_port_rules_mixed_traffic, test_small_credits_mixed_traffic
     - 960 requests from 24 requesters (integer, FADD, CAS128, MON_ARM,
       BAR_QUERY) on 18 lines in three sets, with snoops, 10% home RETRY,
       home poison, slow WB_ACKs and credit backpressure, under the port
       rules

We ran every top-level bench, with the port rules and the late-writeback
check in the environment, with ``dv/run_tests.py --filter top_ -j 2``. All 173
tests pass, the 25 of these two benches included, so none is listed in
``dv/known_failures.txt``. No bench leaves a port rule off. We did not run the
unit benches or ``make test``. Since that run ``top_bound`` has five more
tests, which pass in the runs given under Bench top_bound, the two resend
tests since the new acquire order. The benches ``top_victim`` and
``top_resend`` came later. ``top_victim`` was run on its own, with coverage,
where its 5 tests pass, and ``top_resend`` as given under its own heading.

Trace
~~~~~

.. list-table:: Rules and corner cases against top-level tests
   :header-rows: 1
   :widths: 38 22 40

   * - Rule or corner case
     - Given in
     - Tests
   * - Each (rid, seq) executes at most once, and a retransmission gets the
       original response bit for bit
     - Requirements, invariants
     - the unique-response and response-count checks of every bench,
       ``top_cases::test_dr1_original_plus_copy``,
       ``top_pipeline::test_copy_behind_original``,
       ``top_trace::test_duplicate_fields_not_compared``
   * - No atomic executes unless the unit holds the line Unique
     - Requirements, invariants
     - the serial replay and the home directory in every bench,
       ``top_cases::test_dr2_snoop_same_cycle_as_hit``,
       ``top_hazards::test_request_meets_snoop_readout``
   * - After a snoop hits, at most four more queued operations, then the
       latest data
     - Requirements, invariants
     - ``top_cases::test_snoop_hold_4_5_40_queued``,
       ``top_hold::test_mc12_hold_count_late``,
       ``top_pipeline::test_snoop_offsets_around_request``
   * - Same-line atomics take effect in allocation order
     - Requirements, invariants
     - the serial replay of every bench,
       ``top_cases::test_dr1_back_to_back_same_line``,
       ``top_pipeline::test_same_line_different_requesters``
   * - Poisoned data is never returned as a value nor written back
       unpoisoned
     - Requirements, invariants
     - ``top_cases::test_cas_poisoned_word_clean_neighbours``,
       ``top_trace::test_every_opcode_on_poisoned_granule``,
       ``top_edges::test_err_log_every_ram``
   * - A failed atomic leaves memory unchanged
     - Requirements, invariants
     - the serial replay of every bench, ``top_basic::test_int_ops_hit``,
       ``top_trace::test_dirty_flag_equal_value_writes``
   * - Every accepted request is answered within the response bound
     - Requirements, invariants
     - the bound check of every bench that keeps its assumptions,
       ``top_bound`` (seven tests), ``top_resend`` (two tests),
       ``top_reach::test_bound_one_usable_way``,
       ``top_reach::test_bound_four_snooped_ways``, ``top_progress`` (four
       tests)
   * - Serial replay, counter sums, no two different responses
     - Requirements, checks
     - end checks of every bench
   * - A snoop lands between the read and write of an in-flight atomic
     - Requirements, corner cases
     - ``top_cases::test_snoop_between_read_and_write``
   * - A retransmission arrives before its original completes
     - Requirements, corner cases
     - ``top_cases::test_retransmit_before_complete``,
       ``top_trace::test_duplicate_fields_not_compared``
   * - A CAS targets a poisoned word with clean neighbours
     - Requirements, corner cases
     - ``top_cases::test_cas_poisoned_word_clean_neighbours``
   * - A double-bit error hits a line with twenty queued operations
     - Requirements, corner cases
     - ``top_cases::test_dbe_line_with_20_queued``
   * - A barrier generation wraps while an arrival is late
     - Requirements, corner cases
     - ``top_sync::test_barrier_generation_wrap_late_arrival``,
       ``top_edges::test_barrier_wrap_under_drops``
   * - Each reset alone, in mid-traffic, and an access in the first cycle
       after it
     - Requirements, reset; Reset
     - ``top_basic::test_reset_quiet``, ``top_basic::test_reset_mid_traffic``,
       ``top_edges::test_reset_first_cycle_every_input``,
       ``top_edges::test_reset_mid_traffic_everything``
   * - The four targets
     - Requirements, targets; Latency and throughput
     - ``top_targets`` (three tests), ``top_faults::test_fault_injection_seeds``,
       ``top_faults_seed1`` to ``top_faults_seed8``
   * - Options left out answer PROTOCOL_ERROR, read zero, keep ``m_evt``
       idle
     - Clock, reset and parameters
     - ``top_min::test_min_options_absent``, ``top_min::test_min_int_traffic``
   * - Each output sends exactly its initial credit count, set by the
       credit parameters
     - Clock, reset and parameters; Credits
     - ``top_trace::test_initial_credit_counts``,
       ``top_trace_credits::test_credit_parameters``,
       ``top_trace_credits::test_small_credits_mixed_traffic``
   * - A flit only with a credit, one credit per flit of a two-flit message
     - Credits
     - link models of every bench
   * - No other flit between the beats of a two-flit message
     - Credits
     - port rules of every bench
   * - ``s_snp`` credit after the last flit of the answer, ``s_hgnt`` and
       ``s_snp`` credits at once for a dropped flit
     - Credits; Home-channel errors
     - port rules of every bench, ``top_edges::test_home_channel_errors``
   * - Correct parity, unused fields zero when sent
     - Parity; Flit layouts
     - link models and port rules of every bench
   * - Unused fields ignored when received, operand bits an opcode does not
       use ignored
     - Parity; Operands, alignment and values
     - ``top_trace::test_unused_fields_ignored``
   * - SYNC count on ``m_rsp`` and ``m_evt``, SYNC_IDLE timing, SYNC_IDLE 0
     - Credit recovery
     - port rules of every bench, ``top_trace::test_sync_idle_interval``,
       ``top_cases::test_sr1_credit_recovery``
   * - ``s_req`` SYNC returns the lost credits
     - Credit recovery
     - ``top_cases::test_sr1_credit_recovery``,
       ``top_trace::test_request_parity_drops``,
       ``top_faults::test_fault_injection_seeds``
   * - Corrupted ``s_req`` SYNC ahead, behind, with a full buffer, behind in
       the cycle the last credited flit leaves the buffer, and read as a
       request at O = 8
     - Corrupted SYNC on ``s_req``
     - ``top_credit_sync`` (six tests)
   * - A SYNC read as a request while O is below 8 is handled as that
       request
     - Corrupted SYNC on ``s_req``
     - ``top_trace::test_sync_read_as_request_with_credits_owed_below_eight``
   * - Result of every opcode at each size
     - Opcodes
     - ``top_basic::test_int_ops_hit``, ``top_basic::test_int_ops_miss``,
       ``top_sync::test_fadd_fp32``, ``top_sync::test_fadd_fp64``,
       ``top_cases::test_dr3_cas128_beside_64bit``
   * - An OK atomic writes even an equal value, LOAD and MON_ARM do not
     - Operands, alignment and values
     - ``top_trace::test_dirty_flag_equal_value_writes``,
       ``top_trace::test_monitor_arm_rules``
   * - Decode checks answered PROTOCOL_ERROR
     - Operands, alignment and values
     - ``top_basic::test_protocol_errors``, ``top_min::test_min_options_absent``
   * - Barrier word, arrival index, release, mismatch, no members
     - Barrier operations
     - ``top_sync::test_barrier_release``, barrier replay of every bench
   * - Staging at once or at the release, a second staging write replaces
       the first
     - Barrier operations
     - ``top_sync::test_barrier_release``,
       ``top_trace::test_barrier_walk_stage_and_queue``
   * - Staging write and operations in flight in one serial order
     - Barrier operations
     - ``top_spec::test_bar_stage_against_operations_in_flight``
   * - Clearing walk of 256 cycles, RETRY and PSLVERR until WALK_DONE
     - Barrier operations; Reset
     - ``top_sync::test_dr9_reset_mid_barrier``,
       ``top_trace::test_barrier_walk_stage_and_queue``
   * - Barrier operations answered RETRY while six or more are held
     - Barrier operations
     - ``top_trace::test_barrier_walk_stage_and_queue``
   * - Barrier operations take a pool entry and no tracker entry
     - Barrier operations
     - ``top_pipeline::test_admission_tracker_full``
   * - BAR_STAGE while STAGE_BUSY gets PSLVERR and is dropped
     - Registers
     - ``top_trace::test_barrier_walk_stage_and_queue``
   * - MON_ARM reads and arms, wakes on any OK write and on a snoop, not
       on reads
     - Monitors
     - ``top_sync::test_monitor_wake``, ``top_monitor`` (four tests)
   * - Wake on eviction, arm replaces, POISONED MON_ARM keeps the monitor,
       one WAKE queued, re-arm keeps it, reset disarms
     - Monitors; Reset
     - ``top_trace::test_monitor_arm_rules``
   * - Ack release, protocol error for an ack that stops short, stale acks
       ignored, ack applied whatever the outcome
     - Sequence window and duplicates
     - ``top_basic::test_protocol_errors``,
       ``top_replay::test_ack_flit_sends_nothing``,
       ``top_pipeline::test_ack_covers_previous_sequence``,
       ``top_trace::test_ack_applied_every_outcome``
   * - Outside the window, MERGE, REPLAY
     - Sequence window and duplicates
     - ``top_basic::test_protocol_errors``,
       ``top_pipeline::test_copy_behind_original``,
       ``top_replay::test_new_request_behind_stalled_replays``
   * - Opcode and operands of a duplicate are not compared
     - Sequence window and duplicates
     - ``top_trace::test_duplicate_fields_not_compared``
   * - RETRY for a full tracker, a full pool and the pool reserve, counted
       after the flit's own ack
     - Sequence window and duplicates
     - ``top_pipeline::test_admission_tracker_full``,
       ``top_pipeline::test_admission_pool_reserve``,
       ``top_pipeline::test_admission_pool_full``,
       ``top_trace::test_queued_replay_keeps_entry_in_full_pool``
   * - An entry queued for a replay stays taken until the replay reads it
     - Sequence window and duplicates
     - ``top_trace::test_replay_survives_slot_reuse``,
       ``top_trace::test_queued_replay_keeps_entry_in_full_pool``,
       ``top_pipeline::test_ack_covers_previous_sequence``
   * - RETRY and PROTOCOL_ERROR leave the slot FREE
     - Sequence window and duplicates
     - requester models of every bench,
       ``top_trace::test_ack_applied_every_outcome``
   * - Every reader of a poisoned granule is POISONED, LOAD, MON_ARM and
       either CAS128 granule included
     - Execution
     - ``top_trace::test_every_opcode_on_poisoned_granule``
   * - Poison is cleared only by a new grant from the home node
     - Execution
     - ``top_trace::test_poison_cleared_by_new_grant``
   * - A resent copy is replayed, not refused, ahead of a flit that acks it
     - Ordering
     - ``top_model_cases::test_mc3_req_order``
   * - NEW requests in consecutive cycles and a copy one cycle behind
     - Ordering
     - ``top_model_cases::test_mc5_alloc_bypass``,
       ``top_model_cases::test_mc6_seq_bypass``,
       ``top_cases::test_dr1_back_to_back_same_line``
   * - WAKE after its cause, RELEASE after the last arrival
     - Ordering
     - ``top_monitor`` (four tests), RELEASE events against the barrier model
       in every bench
   * - Every request within ``B`` with a home that answers at once and the
       sets crowded
     - Response bound
     - ``top_readout`` (two tests)
   * - A snoop of a line whose WRITEBACK left in the cycle its line was read
       out is answered with that data, and WB_ACK right after beat 1 is taken
     - Snoops; Messages
     - ``top_readout::test_direct_writeback_snooped_at_once``
   * - Credited resends within ``R`` of their CREDIT_GRANT, in CREDIT_GRANT
       order and ahead of first acquires and writeback starts
     - Messages; Response bound
     - ``top_resend`` (two tests),
       ``top_bound::test_resend_under_load_highest_first``,
       ``top_bound::test_resend_under_load_lowest_first``
   * - One ACQUIRE_UNIQUE per line at a time, credited only after
       CREDIT_GRANT
     - Home-node protocol
     - home model of every bench, ``top_cases::test_home_retry_credit_grant``
   * - No acquire before the WB_ACK of the line's WRITEBACK
     - Home-node protocol; Crossing cases
     - port rules of every bench, ``top_model_cases::test_mc2_wb_ack_hold``,
       ``top_cases::test_sr5_snoop_overtaken_by_wb_ack``
   * - WRITEBACK tag of the evicting miss buffer, slot free before reuse,
       fill after the victim read-out
     - Home-node protocol
     - ``top_trace::test_dirty_flag_equal_value_writes``, port rules of every
       bench, ``top_cases::test_sr2_fill_vs_unread_victim``
   * - Dirty means written since the last GRANT, and CLEAN_INV returns data
       only for a dirty line
     - Home-node protocol; Snoops
     - ``top_trace::test_dirty_flag_equal_value_writes``, port rules of every
       bench
   * - Snoop outcomes (miss, acquire, writeback, idle line, queued work)
     - Snoops
     - ``top_snoop::test_snoop_miss_answered_without_data``,
       ``top_cases::test_snoop_hits_outstanding_acquire``,
       ``top_cases::test_snoop_crosses_writeback``,
       ``top_snoop::test_snoop_on_clean_line_with_one_add``,
       ``top_snoop::test_snoop_on_clean_line_with_one_fadd``,
       ``top_cases::test_snoop_hold_4_5_40_queued``
   * - A line answered to a snoop from the cache is never written back
       afterwards
     - Snoops
     - ``top_trace::test_snooped_line_not_written_back``, the late-writeback
       check of the home model in every bench
   * - A request during a read-out queues behind it
     - Snoops
     - ``top_hazards::test_request_meets_snoop_readout``,
       ``top_hazards::test_request_meets_yield_readout``,
       ``top_hazards::test_request_meets_snoop_readout_in_crowded_set``
   * - Hold counted at the fill, after the miss-timeout RETRYs
     - Snoop hold
     - ``top_cases::test_snoop_hold_4_5_40_queued``,
       ``top_cases::test_sr6_timeout_under_held_snoop``,
       ``top_hazards::test_snoop_and_resend_on_timed_out_acquire``
   * - Set-pressure yield and the way to the oldest waiting chain
     - Snoop hold
     - ``top_cases::test_dr5_five_hot_lines_one_set``,
       ``top_hold::test_dr5_yield_under_snoops``, ``top_tagstage`` (five
       tests)
   * - Crossing cases
     - Crossing cases
     - ``top_model_cases::test_mc1_wb_discard``,
       ``top_model_cases::test_mc2_wb_ack_hold``,
       ``top_cases::test_sr3_late_writeback``
   * - RETRY MISS_TIMEOUT cycles after the ACQUIRE_UNIQUE or after the resend
       that follows CREDIT_GRANT, MISS_TIMEOUT 0
     - Miss timeout
     - ``top_trace::test_miss_timeout_timing``,
       ``top_cases::test_dr7_timeout_late_grant``,
       ``top_model_cases::test_mc4_timeout_keeps_buffer``
   * - The miss timeout runs while a miss buffer is parked after a home
       RETRY
     - Miss timeout
     - ``top_trace::test_miss_timeout_while_parked``
   * - A miss buffer times out at most once between its allocation and its
       grant, even when its ACQUIRE_UNIQUE is resent after the timeout
     - Miss timeout
     - ``top_trace::test_miss_timeout_once_per_allocation``,
       ``top_trace::test_miss_timeout_while_parked``
   * - A resend joins the kept chain, a late fill of an empty chain stays
       resident
     - Miss timeout
     - ``top_trace::test_miss_timeout_timing``,
       ``top_hazards::test_snoop_and_resend_on_timed_out_acquire``,
       ``top_model_cases::test_mc23_wait_carry``
   * - Home-channel errors
     - Home-channel errors
     - ``top_edges::test_home_channel_errors``,
       ``top_edges::test_home_errors_on_live_lines``
   * - Counts, logs and outcome of each SRAM error
     - Errors and containment
     - ``top_edges::test_err_log_every_ram``,
       ``top_reach::test_random_double_flips``,
       ``top_cases::test_sr4_pool_double_error_replay``,
       ``top_faults::test_poisoned_grant_not_quarantined``
   * - ``s_req`` parity drop or overfill and the REQ_PARITY cause
     - Errors and containment; Registers
     - ``top_trace::test_request_parity_drops``,
       ``top_trace::test_overfill_sets_req_parity``
   * - A bad ack and a PROTOCOL_ERROR in one flit count twice
     - Registers
     - ``top_trace::test_ack_applied_every_outcome``
   * - SECDED code and SYNDROME
     - SECDED code
     - ``top_spec::test_secded_syndrome_every_ram``
   * - Quarantine scan, last usable way, write-back one round later
     - Quarantine
     - ``top_spec::test_quarantine_writeback_timing``,
       ``top_spec::test_quarantine_writeback_deferred``,
       ``top_edges::test_quarantine_last_way_refused``,
       ``top_reach::test_quarantine_ways_together``,
       ``top_victim::test_scan_meets_victim_pick``
   * - A quarantined way is unused until reset
     - Quarantine
     - ``top_trace::test_quarantine_and_registers_cleared_by_reset``,
       ``top_victim::test_scan_meets_victim_pick``,
       ``top_victim::test_misses_to_set_with_one_usable_way``
   * - One scrub read every SCRUB_INTERVAL cycles, none at 0, nothing on the
       ports
     - Scrub
     - ``top_scrub`` (three tests), ``top_bank_claim`` (two scrub tests),
       ``top_trace::test_scrub_interval_rate``,
       ``top_cases::test_dr8_scrub_under_traffic``
   * - Quiet outputs in reset, state after reset
     - Reset
     - ``top_basic::test_reset_quiet``,
       ``top_edges::test_reset_mid_traffic_everything``,
       ``top_trace::test_quarantine_and_registers_cleared_by_reset``
   * - Register map, reset values, field widths, W1C, PSLVERR, one wait state
     - Registers
     - ``top_basic::test_apb_registers``,
       ``top_trace::test_register_access_rules``
   * - PADDR[1:0], PSTRB and PPROT ignored, read-only writes ignored
     - Registers
     - ``top_trace::test_register_access_rules``
   * - Events in a clearing cycle, causes set during a W1C, VALID timing
     - Registers
     - ``top_spec::test_error_in_cycle_of_log_clear``
   * - Each IRQ cause and ``irq``
     - Registers
     - CORR in ``top_scrub``, UNCORR in
       ``top_cases::test_dbe_line_with_20_queued``, HOME_ERR in
       ``top_edges::test_home_channel_errors``, MISS_TIMEOUT in
       ``top_trace::test_miss_timeout_timing``, PROT_ERR in
       ``top_basic::test_apb_registers``, REQ_PARITY in
       ``top_trace::test_request_parity_drops``

Gaps
~~~~

These rules cannot be driven or seen through the ports:

* Counters saturate at 0xFFFFFFFF. That takes 2^32 events of one kind, and no
  register presets a counter.
* When several SRAM errors are found in one cycle, ERR_LOG takes them in a
  fixed order. The ports do not show which reads share a cycle. The one
  outcome fixed whatever the cycles (an uncorrectable error kept over a
  correctable one) is reached by ``top_edges::test_err_log_every_ram``.
* ERR_LOG_ROW for the tracker operand and pool RAMs names an entry that the
  ports do not show.
* The barrier queue limit of six held operations is not seen, so the test
  checks only its two ends (five in a row admitted, a long burst refused in
  part).
* The read and write cycles of an atomic are not seen, so the snoop between
  them is swept across the offsets where they can lie.
* Unique ownership is judged through data. An atomic executed without the
  line shows as a lost or misplaced update in the serial replay.
* A SYNC loses to a credited flit. Whether a credited flit was ready in the
  cycle the SYNC fell due is not seen.

A line answered to a snoop from the cache and then written back with the
answer's data, before any acquire of the line, is caught only by
``top_trace::test_snooped_line_not_written_back``. At the ports it looks like
an answer from a writeback slot unless the test knows that no victim was
picked before the snoop. The home model of every bench catches such a
WRITEBACK when its data or dirty flag differs from the answer, or when the
line was acquired again in between.


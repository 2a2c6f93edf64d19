Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. Every fault below was shown with a
failing case, and the plan was fixed before RTL started. A second review, of
the link and home-node protocol, added the SR rows. A third review, of the
split tag stage and the tracker pipeline, added the TR rows. The KP rows come
from a review of the yield keep flag, and the CO rows from a review of the
acquire order.

The last column of every table names the test (bench::test) or the run that
covers the finding. The results of TR1, TR2 and RT8 to RT13 are from the
``.ci/run`` of the revision that adds them (``make test`` and ``make
formal``). The older results are from the runs named when each row was
added. The ``top_victim`` results in RT7, RT11, TP5 and the last table are
from a run of that bench alone and from copies of the RTL with one guard
removed (verification plan, Bench top_victim). The ``rfa_cache`` results for
the read-out accept, yield take and ``er_quarantine`` vetoes in the last table
come from single tests of that bench with coverage and from copies of the tree
with one veto removed (verification plan, Unit benches).

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 27 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Two requests for one line arrive in consecutive cycles. The second
       looks up the line before the first is allocated, so both link behind
       the old tail (or both start a chain and miss). An original and its
       retransmission back to back are both classified NEW the same way.
     - data corruption, hang
     - allocation-stage bypass into the classification stage for the line and
       for (rid, seq)
     - ``top_cases::test_dr1_back_to_back_same_line`` (pass), ``top_cases::test_dr1_original_plus_copy`` (pass)
   * - DR2
     - A request hits an idle line while a snoop or a victim pick takes the
       same way in the same cycle. The request then writes a line the unit no
       longer holds.
     - data corruption, Unique lost
     - every tag decision in one stage, a hit pins the way in that cycle,
       fixed priority within a set
     - ``top_cases::test_dr2_snoop_same_cycle_as_hit`` (pass)
   * - DR3
     - 32-bit ADDs to line+0 and line+4 issue back to back. They share one
       73-bit row, so the second reads a stale row and its write erases the
       first. CAS128 beside a 64-bit op fails the same way.
     - data corruption
     - hazards, read skip and forwarding per granule, with the whole row
       forwarded and merged
     - ``top_cases::test_dr3_packed_32bit_counters`` (pass), ``top_cases::test_dr3_cas128_beside_64bit`` (pass)
   * - DR4
     - An op issued one cycle after an FADD on the same granule gets no
       forwarded value and writes before the FADD, which then overwrites it.
       Op classes writing at different stages can also meet on one bank.
     - data corruption
     - ops behind an FADD wait until its result can be forwarded, and bank
       reservation checks writes against writes
     - ``top_sync::test_dr4_fadd_then_op_every_gap`` (pass)
   * - DR5
     - Four hot lines pin every way of a set and their chains never empty,
       so a fifth line in the set waits forever. With three ways quarantined
       one hot line does it alone.
     - hang
     - set-pressure yield under the snoop hold rule, way to the oldest
       waiter
     - ``top_cases::test_dr5_five_hot_lines_one_set`` (pass), ``top_hold::test_dr5_yield_under_snoops`` (pass),
       ``top_progress::test_set_pressure_several_sets`` (pass)
   * - DR6
     - Sixteen misses to a fully pinned set take every miss buffer before a
       victim, and the pinned chains then cannot re-acquire after snoops.
     - hang
     - victim and miss buffer taken together in age order, a waiting chain
       holds neither
     - ``top_cases::test_dr6_misses_to_pinned_set`` (pass)
   * - DR7
     - After a miss timeout frees its entries the way is unpinned. Another
       line takes it and the late grant writes the old line into it. Keeping
       the entries instead would run their resends twice.
     - data corruption, duplicated update
     - fill pin held until the fill, entries answered RETRY, resends chain
       behind the same fill
     - ``top_cases::test_dr7_timeout_late_grant`` (pass), ``top_model_cases::test_mc9_timeout_pin`` (pass)
   * - DR8
     - Scrub reads a flipped granule while an ADD to it is in flight and
       writes the corrected old value after the ADD.
     - data corruption
     - scrub only on lines with an empty chain and nothing in flight, and the
       line stays pinned while scrub runs
     - ``top_cases::test_dr8_scrub_under_traffic`` (pass), ``top_cases::test_dr8_repeated_single_flips`` (pass)
   * - DR9
     - Reset does not clear the barrier SRAM, so after a reset in mid-traffic
       a barrier keeps a stale generation or count and releases early or
       never.
     - hang
     - clearing walk after reset with barrier ops answered RETRY, staged
       count applied at once while the arrival count is zero
     - ``top_sync::test_dr9_reset_mid_barrier`` (pass)
   * - DR10
     - With 64 requesters and windows of 8, bases get RETRY while later
       sequences complete and hold pool entries no ack can free. After about
       37 such requesters the pool is full and every request gets RETRY.
     - hang, target missed
     - a sequence other than the base is admitted only while more than 64
       pool entries are free
     - ``top_cases::test_dr10_full_windows`` (pass), ``top_targets::test_target_contended_add`` (pass)
   * - DR11
     - A one-word ADD stream writes its bank every cycle. Issue always picks
       the stream, so fills, read-outs and snoops on that bank never get in.
     - hang
     - fills, then read-outs, then the oldest atomic, with a blocked
       higher-priority access reserving its bank slot
     - ``top_cases::test_dr11_stream_with_bank_conflicts`` (pass)
   * - DR12
     - One queued op per ownership after a fill lets a request behind 63
       others wait 64 ownerships, four times the stated bound.
     - requirement missed
     - a held snoop is answered after min(4, queued) ops, so 16 ownerships
     - ``top_cases::test_dr12_snoop_every_fill`` (pass)

Protocol review
---------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 27 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR1
     - A dropped flit on ``s_req``, ``m_rsp`` or ``m_evt`` loses its credit
       for good. At 1% drops every channel runs dry within a test.
     - hang
     - SYNC flits carry the sender's running count and the receiver returns
       the difference
     - ``top_cases::test_sr1_credit_recovery`` (pass), ``top_model_cases::test_sr1_credit_sync_under_drops`` (pass)
   * - SR2
     - A fill is written into a way whose dirty victim has not yet been read
       out, so the victim's data is lost.
     - data corruption
     - for a valid victim a miss buffer is taken only when its writeback
       slot is free, and the fill of the way waits until the read-out has
       read every bank
     - ``top_cases::test_sr2_fill_vs_unread_victim`` (pass), ``top_model_cases::test_sr2_fast_grant_dirty_victim`` (pass)
   * - SR3
     - A WRITEBACK arrives at the home node after a snoop answer moved the
       line on, and its stale data overwrites newer data.
     - data corruption
     - the home node discards WRITEBACK data when the unit is no longer the
       recorded owner, and still returns WB_ACK
     - ``top_cases::test_sr3_late_writeback`` (pass), ``top_model_cases::test_mc1_wb_discard`` (pass)
   * - SR4
     - A double-bit error in the response pool turns the replay of an
       executed atomic into POISONED, so a retransmission gets a different
       answer and the requester cannot tell whether it ran.
     - wrong response
     - two pool copies in separate RAMs, replay from the other copy, POISONED
       only when both are uncorrectable
     - ``top_cases::test_sr4_pool_double_error_replay`` (pass)
   * - SR5
     - WB_ACK overtakes a snoop for the same line. The unit acquires the line
       again and holds the snoop on the new acquire, while the home node
       waits for the snoop answer before granting.
     - hang
     - the home node withholds WB_ACK until every snoop it sent for the line
       before the WRITEBACK arrived has been answered
     - ``top_cases::test_sr5_snoop_overtaken_by_wb_ack`` (pass), ``top_model_cases::test_mc2_wb_ack_hold`` (pass)
   * - SR6
     - A miss timeout answers the waiting entries RETRY while a snoop is held
       for operations among them, so the snoop waits for operations that no
       longer exist.
     - hang
     - the held count is taken at the fill, so entries that a miss timeout
       answered RETRY are not counted, and the snoop is answered right after
       the fill when none are left
     - ``top_cases::test_sr6_timeout_under_held_snoop`` (pass)

Two cases are not faults but sit close to a limit. The distinct-miss target
has about 2% margin (126 to 131 cycles of miss-buffer occupancy against 133
allowed), and ``make perf-distinct-miss`` measures the resulting rate. Forwarding a CAS result
into a following ADD takes about 2.0 ns of the 2.35 ns cycle, and no timing
run of the full block has checked it yet.

Model-checking findings
-----------------------

The rumur models of the protocol and of the pipeline produced the
counterexamples below, each with its fix turned off, and ``make model``
finds every one of them again. The model checking note describes the models
and their sizes under Message model and Pipeline model. MC1, MC2 and MC4 to
MC9 reproduce faults already fixed above, and MC3, MC10 and MC11 are new
rules.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 27 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - MC1
     - A late WRITEBACK, sent after its snoop was answered from the
       writeback slot, overwrites the next owner's update (same as SR3).
     - data corruption
     - the home node discards the data and still returns WB_ACK
     - ``top_model_cases::test_mc1_wb_discard`` (pass)
   * - MC2
     - WB_ACK overtakes a snoop and the snoop is held on the re-acquire
       (same as SR5).
     - hang
     - the home node withholds WB_ACK behind earlier snoops
     - ``top_model_cases::test_mc2_wb_ack_hold`` (pass)
   * - MC3
     - A resent copy overtaken by a later flit that acknowledges its
       sequence falls below the window and is answered PROTOCOL_ERROR after
       the original's OK.
     - two different responses
     - the mesh delivers one requester's flits in order
     - ``top_model_cases::test_mc3_req_order`` (pass)
   * - MC4
     - A timed-out miss buffer is released, and its late GRANT is an
       unexpected message.
     - hang
     - the miss buffer stays until the late grant
     - ``top_model_cases::test_mc4_timeout_keeps_buffer`` (pass)
   * - MC5
     - Back-to-back requests for one line both start chains (same as DR1).
     - data corruption
     - line bypass from allocation into lookup
     - ``top_model_cases::test_mc5_alloc_bypass`` (pass)
   * - MC6
     - A copy one cycle behind its original is allocated again (same as
       DR1).
     - duplicated update
     - (rid, seq) handled in one cycle, so the copy sees IN_FLIGHT
     - ``top_model_cases::test_mc6_seq_bypass`` (pass)
   * - MC7
     - A victim pick takes a way that a same-cycle hit relies on (same as
       DR2).
     - data corruption
     - a hit pins the way in its lookup cycle
     - ``top_model_cases::test_mc7_same_cycle_pin`` (pass)
   * - MC8
     - Back-to-back ADDs on one granule, the second reads stale data (same
       as DR3).
     - data corruption
     - read skip and forwarding per granule
     - ``top_model_cases::test_mc8_forward`` (pass)
   * - MC9
     - A timeout drops the fill pin, and the late fill writes a way no
       longer reserved for its line (same as DR7).
     - data corruption
     - fill pin kept until the late grant
     - ``top_model_cases::test_mc9_timeout_pin`` (pass)
   * - MC10
     - A victim pick takes a way whose snoop read-out is pending, so the
       line is read out twice and written back after it was given up.
     - data corruption
     - a way held or read out for a snoop counts as pinned
     - ``top_model_cases::test_mc10_snoop_pin`` (pass)
   * - MC11
     - A strict age-order miss arbiter waits on a head that cannot get a
       way while the chain pinning that way waits to re-acquire it.
     - hang
     - the miss arbiter takes the oldest head that can get a way now
     - ``top_model_cases::test_mc11_miss_skip`` (pass)
   * - MC12
     - The hold budget was counted two registers after the snoop match, and
       operations picked meanwhile were not charged, so up to six ran after
       the match.
     - snoop bound exceeded
     - the cache arms the budget one cycle after the match and an operation
       picked in the match cycle is charged
     - ``top_hold::test_mc12_hold_count_late`` (pass)

The pipeline model was first written with a request ordered ahead of a
snoop that meets it in the same cycle. It now runs the snoop match, the
victim pick and then the lookup, the old order is kept as a second run, and
both pass. The split tag stage takes the snoop match, the lookup and then the
victim pick, and no model run has that order yet.

Findings after the RTL
----------------------

The small-size proofs, the long fault seeds and the directed tests found the
faults below in the RTL. RT3 is a gap between the plan and the RTL of DR11,
RT14 is a fault of the response bound in the interface specification, RT15
is a term of that bound which the RTL did not meet until the acquire order
was changed, and the others are new.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 27 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RT1
     - Missing snoops keep arriving in snoop slot 0 and the home node
       returns each m_snprsp credit while slot 0 is ready. A held snoop in
       slot 1 waits for as long as the stream runs, because the sender and
       the read-out register always served the lowest slot.
     - snoop bound exceeded, hang
     - round-robin pick across the snoop slots for the sender, the read-out
       register and the writeback RAM read
     - ``make formal`` task coh_bmc (pass), ``top_snoop_fair::test_held_snoop_beside_miss_stream`` (pass)
   * - RT2
     - A GRANT carries poison bits. The tag stage marks the way as having
       seen an uncorrectable error, and the way is quarantined when its
       chain ends, although poison from the home node is no SRAM error.
     - lost capacity, counters wrong
     - the way is marked only by an uncorrectable read, the poison bit is
       still stored and written back with the line
     - ``top_faults::test_poisoned_grant_not_quarantined`` (pass), ``rfa_cache::poisoned_line_quarantine`` (pass)
   * - RT3
     - A one-word ADD stream writes its bank every cycle with its reads
       skipped by forwarding. A chain head that needs a read of the same
       bank (for example the last operations of a held snoop) never finds a
       free slot, because only blocked fills and read-outs reserve their
       bank slot (the DR11 fix covers atomics in the plan but not in the
       RTL). The snoop is answered only when the stream ends.
     - snoop and response bound exceeded, hang under a stream that never ends
     - the oldest ready head that the bank slots hold back gets its banks
       and completion slot held for a later pick, at the cost of one write
       slot and one pick of the stream. That lets the tracker fill in the
       mixed stream, so rfa_resp also lets a waiting RETRY go ahead of the
       completions, which had held it back for the length of the stream.
     - ``top_starve::test_held_snoops_beside_bank_stream`` (pass),
       ``top_cases::test_dr11_stream_with_bank_conflicts`` (pass, 0.941 per
       cycle), ``a_blocked_head_issues`` in every top-level bench,
       ``top_progress::test_integer_head_on_fadd_bank`` (pass)
   * - RT4
     - The home node snoops each of four hot lines of a set one cycle after
       every GRANT. Each way cycles through the hold, the read-out and the
       re-acquire and is never idle, so the set-pressure yield never fires
       and a fifth line of the set waits for as long as the hot traffic
       runs (8,536 cycles against the response bound of 6,030 in the test).
     - response bound exceeded, starvation under traffic that never ends
     - a snoop read-out frees its way, as a yield read-out does, while a
       chain of the same set waits for a way, and the freed ways go to the
       waiting chains oldest head first
     - ``top_reach::test_bound_four_snooped_ways`` (pass),
       ``top_reach::test_bound_one_usable_way`` (pass),
       ``rfa_cache::snoop_frees_way_for_waiting_chain`` (pass),
       ``a_way_wait_bounded`` in every top-level bench,
       ``top_progress::test_reacquire_after_snoop_older_head_waiting``
       (pass)
   * - RT5
     - An FADD issued one cycle ahead of a MON_ARM on the other granule of
       its line writes in the cycle after the arm lands, so its write event
       wakes the new monitor although the MON_ARM read was ordered after it.
     - one extra WAKE
     - the arm is held back one cycle while an FADD is in the stage behind
       it, so the FADD's write lands in the arm's cycle, and an event in the
       arm's cycle is ordered before the arm
     - ``top_monitor::test_write_before_arm`` (pass), ``a_no_loss_at_arm``
       in every top-level bench
   * - RT6
     - With the bank hold of RT3 in place, the tracker fills during the
       mixed stream and two requests are answered RETRY. rfa_resp served
       completions ahead of the immediate queue, so the RETRYs left only
       when the stream ended, about 1,000 cycles later.
     - response bound exceeded for RETRY
     - an immediate response that has waited 32 cycles goes ahead of the
       completions
     - ``top_cases::test_dr11_stream_with_bank_conflicts`` (pass, 0.941 per
       cycle)
   * - RT7
     - A chain ends in the cycle its way is read out for a yield. The chain
       end reaches the tag stage a cycle later, after a new miss has taken
       the way, and clears the new line's chain pin, so a second miss can
       take the way from under its chain.
     - two chains on one way, data corruption (rare)
     - the tag stage drops a chain end that names the way of the previous
       cycle's yield read-out
     - ``rfa_cache::chain_end_after_yield_read`` (pass, fails without the
       fix), ``make formal`` task cache_tags_prove (pass). No top-level test
       reaches the case. ``top_victim::test_yield_readout_meets_chain_end``
       (pass) reaches it when replays of answered requests delay the capture
       of the chain's last response (``c_chain_end_after_yield_read``,
       8 hits). On a copy without the fix that test passes and nothing
       fires, also with ``a_chain_way_pinned`` (rfa_tracker_pin_sva), which
       checks that a chain that holds its line or waits for its fill keeps
       its way's chain pin. As read from the RTL, the freed way is offered
       to a pick only from the cycle after (RT10), when the stale end is
       applied ahead of the pick. The case is neither reached at the top
       level nor proved unreachable (see the guard-removal runs below).
   * - RT8
     - A snoop is held on a PEND way and its read-out waits for the fill.
       The cache allocates a miss buffer on the same way again and again, and
       each new buffer extends the fill wait, so writeback read-outs keep
       going ahead of the snoop read-out. The rfa_coh proof had assumed this
       away.
     - snoop bound exceeded
     - the fill wait of a snoop slot covers only the miss buffers that were
       on its way in the cycle after its lookup, and a buffer allocated later
       does not hold the read-out back. The case cannot be reached through
       the ports of ``rfa_top``, because the tag stage never offers a PEND,
       HELD or SNOOPED way as a victim.
     - ``make formal`` tasks coh_bmc (depth 50) and coh_bmc4 (depth 70)
       without the assumption (pass), a copy with the old fill wait
       fails ``a_hold_answered``, ``a_no_fill_while_held`` in every top-level
       bench
   * - RT9
     - The cache returns a line to a snoop slot before it has taken that
       slot's read-out, or a second time. The slot answers the snoop with
       that line. The rfa_coh proof had assumed this away.
     - data corruption
     - a snoop slot takes a line only after rfa_coh_rdo has seen the cache
       take its read-out, and one line per read-out, and every other line
       sent to a snoop destination is ignored. The case cannot be reached
       through the ports of ``rfa_top``, because rfa_cache_pseudo returns one
       line to the destination of each read-out it takes.
     - ``make formal`` tasks coh_bmc and coh_bmc4 with
       ``a_line_after_readout`` (pass), a copy with the old line
       return fails it, ``a_rdo_data_due`` and ``a_rdo_snoop_dest`` in every
       top-level bench
   * - RT10
     - A yield read-out, or a snoop read-out turned into one, frees a way in
       cycle C, and a waiting miss takes the way in C. The old chain still
       names the way until the LOST event of C+1 is applied, so two chains
       name one way, and a timeout or hold on it matches both.
     - two chains on one way, data corruption
     - a freed way is offered to the victim pick only from C+1, through the
       registered victim candidate of its set. The tracker proof and its
       simulation twin now allow no overlap of two chains on one way.
     - ``rfa_cache::yield_way_waits_for_lost`` and
       ``rfa_cache::chain_end_after_yield_read`` (pass, both fail
       without the fix), ``top_reach::test_quarantine_ways_together``
       (pass, trips ``a_freed_way_held_back`` without the fix),
       ``top_tagstage::test_yield_readout_and_new_miss`` (pass),
       ``make formal`` tasks cache_tags_prove and tracker_prove (pass), ``a_chain_way_unique`` in every top-level bench
   * - RT11
     - The quarantine scan asks rfa_err to quarantine a way, and in that
       cycle or the next, before ``er_quarantine`` shows it, a miss picks the
       way as its victim. The way takes the new line and is then quarantined
       for another line's error.
     - lost capacity, wrong quarantine
     - a way with a quarantine request pending is no victim candidate until
       ``er_quarantine`` shows it
     - ``rfa_cache::no_victim_while_quarantine_due`` (pass, fails
       without the fix), ``make formal`` task cache_tags_prove with
       ``a_victim_not_quarantine_due`` (pass),
       ``top_victim::test_scan_meets_victim_pick`` (pass), which reaches the
       pick in the cycle of the request (``c_veto_scan``) and in the cycle
       after it (``c_veto_qrt_request``). On a copy without the veto of the
       scan pointer, and on one without the veto of ``ca_qrt_valid``, that
       test trips ``a_victim_not_quarantine_due``.
       ``top_reach::test_quarantine_ways_together`` and
       ``top_edges::test_quarantine_last_way_refused`` pass without the fix
       with the assertion bound.
   * - RT12
     - Two flips in the first parity slice of an ``s_req`` SYNC flit pass
       parity. A count that is ahead returns more credits than were lost,
       and a SYNC read as a request is counted and paid for, so the mesh
       could end with 9 credits of 8. This is outside the fault model of
       the requirements, which flips one bit per flit.
     - credit over-return, input buffer overrun
     - rfa_link_rx keeps the count of credits it owes the sender. A SYNC
       count that is ahead returns at most the lost flits, one that is behind
       withholds at most 8 plus the owed count, and a credited flit that
       arrives with all 8 owed is dropped as an overfill and counted in
       REQ_PAR_DROPS. The outcome is given in the interface specification,
       section "Corrupted SYNC on s_req".
     - ``top_credit_sync::test_sync_ahead_after_losses``,
       ``test_sync_behind_after_losses``, ``test_sync_ahead_full_buffer``,
       ``test_sync_behind_full_buffer`` and
       ``test_sync_read_as_request_full_buffer`` (pass), covers
       ``c_withheld`` and ``c_overfill``
   * - RT13
     - ``top_reach::test_random_double_flips`` left out of its operand count
       a POISONED atomic on a granule that the home image had already
       poisoned, although rfa_err counts an operand error on it as the
       specification says. With the miss timing of the new tag stage such a
       request met an operand flip, and the test expected UNCORR_COUNT 537
       where the unit reported 538.
     - test gap, no design fault
     - such a request with an operand flip made while it was in the unit
       and not matched to another request counts toward the upper end of
       the expected UNCORR_COUNT. The lower end is unchanged.
     - ``top_reach::test_random_double_flips`` (pass)
   * - RT14
     - Three ways of a set are quarantined, and the 64 tracker entries sit on
       lines of their own in that set. Each ownership of the last way
       completes one operation, so the last response came after 9,536
       cycles, against a bound of 6,030 that counted ``ceil(N / H)`` = 16
       ownerships of four operations each. The derivation also took the
       fill of the holder that frees a way as ``L``, although with home
       RETRY it takes ``2L + D``, and it left out the unit's resend after
       CREDIT_GRANT.
     - response bound understated (document gap)
     - the interface specification (Response bound) counts ``K = N``
       ownerships when a way of the request's set is quarantined, takes
       ``A + E`` as the wait for a way, and adds the resend ``R`` to the
       acquire after RETRY, with ``R`` stated as a limit on the unit and
       ``m_hreq`` credits taken as returned at once. The bound is now ``K * (2A + 2E) + 64 * (Cr + 1) + 14``. No RTL change.
     - ``top_bound::test_response_bound_one_way_many_lines`` (pass, 9,536
       of 23,694 cycles), ``top_bound::test_response_bound_deep_chain_home_retry``
       and ``top_bound::test_response_bound_random_set_home_retry`` (pass,
       resends within 4 and 5 cycles), ``top_reach::test_bound_one_usable_way``
       (pass), and ``test_response_bound_one_way_many_lines_home_retry``
       (pass, 22,528 of 51,342 cycles). No test pays the wait term on every
       ownership.
   * - RT15
     - The home answers in 1 to 3 cycles and every first acquire is
       answered RETRY, with the CREDIT_GRANTs of eight miss buffers sent
       back to back. A credited ACQUIRE_UNIQUE leaves up to 28 cycles (the
       highest buffer credited first) and 42 cycles (the lowest first)
       after its CREDIT_GRANT, against ``R`` = 16. The acquire pick takes
       the lowest waiting buffer and puts direct writebacks first, and a
       CREDIT_GRANT waits in the grant queue behind a GRANT whose victim is
       not yet read out. No constant ``R`` follows from the present terms
       of the bound.
     - response bound term not met
     - credited resends go ahead of first acquires and in the order of their
       CREDIT_GRANTs, no writeback starts while a resend waits, and RETRY,
       CREDIT_GRANT and WB_ACK queue apart from GRANT beats, reviewed below
       (Review of the acquire order)
     - ``top_bound::test_resend_under_load_highest_first`` and
       ``top_bound::test_resend_under_load_lowest_first`` (pass, longest
       resend 7 cycles in each), ``a_resend_within_bound``
       in every top-level bench, ``make formal`` tasks coh_order_order2 and
       coh_order_order4 (pass, bounded)

Review of the pipelines
-----------------------

The split tag stage, which takes the snoop match, the lookup and the victim
pick side by side from one cycle view, and the tracker pipeline with
registered issue limits and bank claim and a miss pick made for both
acknowledge values were reviewed from their notes. The reviewer had no
part in either change and read no RTL, only the requirements, the interface
specification, the microarchitecture and implementation notes and the tables
above. The cases worked through were:

- DR2 again, with a hit, a snoop and a victim pick of one way in C, C+1 and
  C+2,
- RT7 again, with a chain end in the yield read-out cycle and every other
  tracker message that names (set, way) in the cycle after it,
- a snoop between the read and the write of an atomic,
- a yield and a new miss on one way, and a snoop read-out that frees a way,
- the stale cycles of the split picks, against DR1,
- the hit latency, contended ADD and distinct-miss budgets.

All of them were found sound except where TR1 applies. TR2 is a timing
finding.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 27 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR1
     - As the note stated the tag states, a HELD way counted as pinned only
       through its chain pin. A chain end picked in the cycle of a snoop
       match (or under a set-pressure yield) clears the pin while the hold
       runs, and a miss waiting for a way in the set then picks the HELD way
       as its victim. The snoop read-out later reads the new line's data
       into the old line's answer and takes the way from the new line.
     - data corruption, Unique lost
     - none in the RTL, which never took a HELD way, because a victim
       candidate is only an INV, VALID or REACQ way. The note was wrong and
       now says so. ``a_victim_not_held`` was added to the tag-stage proof.
     - ``rfa_cache::held_way_not_a_victim`` (pass, passes on the
       earlier RTL too, which never had the fault), ``make formal`` task
       cache_tags_prove (pass),
       ``top_tagstage::test_snoop_at_chain_end_with_waiting_miss`` and
       ``top_tagstage::test_yield_chain_ends_under_budget`` (pass). The
       first test reads from each snoop answer how many of the chain's ADDs
       it holds, checks that this is a prefix that holds every ADD answered
       before the snoop was sent, and requires trials in which the snoop met
       the chain before its last ADD and with that ADD still in the unit
       (48 and 96 of 144). All five top_tagstage tests, in this form, also
       pass on the RTL before the registered victim candidate (6071619),
       which never had the fault. The port outcomes of the two RTLs differ
       only in the cycle at which they switch: a snoop sent with the chain's
       last ADD is ordered after it on the earlier RTL and before it now,
       and a snoop of the victim candidate wins up to 2 cycles after the
       miss on the earlier RTL and up to 4 now. The interface specification
       leaves both orders free (Snoops), so no check at the ports can fail
       on the earlier RTL without taking its expected value from the
       design, and no run shows that the tests reach the case.
   * - TR2
     - ``tr_miss_line`` still ran through the whole victim pick to
       ``ca_miss_ack``, ``ca_miss_way`` and ``ca_vic_line``, about 1.4 to
       1.5 ns, a port-to-port path of rfa_cache against the 950 ps that a
       unit layout with 700 ps port delays leaves.
     - setup slack missed in ``make pnr``
     - each set registers a victim candidate (way and valid) from the next
       way state. The pick selects it by the set bits of ``tr_miss_line``
       and vetoes it when a decision of the same cycle names the way (snoop
       take, allocating hit, scrub start, read-out accept, yield take or
       quarantine). A freed way is offered from the next cycle.
     - whole-block ``make synth``: no path from ``tr_miss_line`` is among
       the worst, but the candidate registers end a -993.6 ps path from the
       cache's fill-done register (the run without a delay target in the
       implementation note, Synthesis). ``make synth
       SYN_DESIGN=rfa_cache`` was not run on this tag stage.
       ``top_tagstage::test_snoop_and_victim_pick_same_way`` and
       ``top_tagstage::test_hit_and_victim_pick_same_way`` for the vetoes
       (pass)

The review left three questions open and reported no fault on them:

- whether an operation picked in the cycle the hold is armed is charged to
  the budget, because the pick path sees the hold only two cycles after the
  match,
- when ``tr_chain_end`` is sent relative to the line leaving the tracker's
  CAM, since a request that joins a chain whose end was already sent would
  not read ``ca_lk_state``,
- the whole-block arrival of ``lk_alloc``, which now gates ``ca_miss_ack``.

Review of the registered pipelines
----------------------------------

The timing redesign registers the tag stage's updates and lookups, moves
admission to I2 and allocation to I3, and registers the miss acknowledge and
the snoop result. Each unit's new pipeline was written into the
microarchitecture note first. One reviewer who had no part in it read the
requirements, the interface specification, the notes and the tables above,
read no RTL, and worked the cases by hand. Nothing was simulated for the
review. The cases worked through were:

- DR1 for lines and for copies one, two and three cycles apart, with the
  request ahead joining, starting or answered RETRY,
- DR2 with a snoop or a victim pick in the request's I1, I2 and I3,
- RT7, TR1 and TR2 as they now run, including a chain end that meets a
  snoop match,
- a way freed in one cycle and picked in the next, a chain end and a victim
  pick on one way, a yield and a new miss on one way, a yield take against a
  snoop, and a snoop between the read and the write of an atomic,
- the cache events of I2 and I3 against the lookup record,
- captures, cancels and acks against the dedupe answer of the cycle before,
  and the tracker and pool room flags,
- the registered miss acknowledge against the tracker's next presentation
  and the miss-buffer count, and the snoop result against the next snoop and
  the hold arm,
- the three cycle targets.

The rows below are the faults it showed and the cases the notes left open.
Where a row says that a test fails without the fix, the test was run on a
copy of the RTL with that guard removed.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 27 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TP1
     - A request for a yielding line is allocated, its lookup record hits
       the SNOOPED way in I1, and the yield read-out reads its banks in the
       request's I2. In I3 the read-out empties the way and LOST takes it
       from the chain, and then the lookup pin of I3 sets the chain pin
       again. The way stays INV and pinned with no chain until reset, and a
       set that loses every way hangs. A snoop read-out of an idle line read
       in the I2 of the line's first request does the same.
     - hang
     - the lookup pin of I3 is not applied when a read-out read record of
       the same cycle names the way, and LOST of I3 takes the way from a
       starting or joined chain
     - ``rfa_cache::read_out_around_new_pin`` (pass),
       ``rfa_tracker::lost_in_i3_takes_the_way_of_a_new_chain`` (pass),
       ``top_hazards::test_request_meets_snoop_readout``,
       ``test_request_meets_yield_readout`` and
       ``test_request_meets_snoop_readout_in_crowded_set`` (pass), and
       ``top_basic::test_reset_mid_traffic`` (pass). Both top-level benches
       reach the read-out in I2 and the withheld pin
       (``c_read_out_in_lookup_i2``, ``c_pin_withheld_by_read_out``). On a
       copy without the pin veto and the LOST of I3, the cache test, the
       first two top_hazards tests and ``top_basic::test_reset_mid_traffic``
       fail ``a_pin_not_on_empty_way``, and the tracker test fails its own
       check (a miss shown while its set had no usable way). With only the
       LOST of I3 removed, the first two top_hazards tests and the
       top_basic test pass, the crowded-set test trips
       ``a_chain_way_unique``, and the tracker test fails its own check
       (table below).
       ``a_pinned_way_owned`` bound to ``rfa_top`` in every top-level
       bench (fires in ``top_basic`` when chain ends are suppressed).
   * - TP2
     - With the tracker full of entries that wait for the last usable way
       of a set, a request in every cycle for the line in that way is
       answered RETRY. Its lookup record vetoed every victim pick of the
       way, or kept the line's empty chain and its pin.
     - hang while the stream lasts
     - only an allocated I3 record vetoes the victim pick, and the candidate
       avoids the way of an I2 record only when its set has another. A chain
       is held against its end only by a request that rfa_ingress admits in
       I2 (``lk_admit``) or allocates in I3.
     - ``rfa_tracker::empty_chain_ends_under_refused_lookups`` (pass, the
       chain ended 30 cycles late without the fix),
       ``rfa_cache::candidate_avoids_lookup_stream`` (pass),
       ``top_hazards::test_retry_stream_on_last_usable_way`` (pass), which
       reaches the stream of RETRYs to the last way while the tracker waits
       for it (``c_refused_on_last_way``), and
       ``top_hazards::test_retry_stream_on_timed_out_line`` (pass). In the
       first, the entry freed by X is taken by a request of the stream,
       which joins X's chain, so the way is yielded, and the test passes
       without either guard. In the second, a miss timeout has emptied X's
       chain and 64 ADDs on Y fill the tracker, so X's chain ends at its
       fill with refused lookups of X naming the way in every cycle. It
       fails in all 11 trials both without the rule that only an admitted
       request holds a chain and with the I2 record veto restored (table
       below). ``rfa_cache::victim_vetoed_by_lookup_records`` also fails
       with the veto restored, on its own check of the acknowledge.
   * - TP3
     - A copy of a DONE sequence s is queued as a replay, and the next flit
       of the requester releases s. Sequence s+8 takes the slot and pool
       entry and is captured before the replay is read, and the replay sends
       the result of s+8 labelled s.
     - data corruption
     - a pool entry whose replay is queued is freed only after the replay
       has read it, so the replay always sends the stored response of its
       own sequence
     - ``rfa_request::replay_after_release_and_reuse`` and
       ``rfa_request::replay_after_release_gap_one`` (pass, both fail
       ``a_replay_commit_entry`` without the fix, and the bench's own checks
       when the checkers are removed), the dedupe proof (``a_holds`` fails
       in the induction step without the fix),
       ``top_pipeline::test_ack_covers_previous_sequence`` (pass). The first
       version of the fix dropped such a replay, which the interface
       specification does not allow, and that top-level test caught it.
   * - TP4
     - A clean line has one queued ADD when a CLEAN_INV matches. The ADD
       writes in w, and the issue and pseudo logic see the dirty bit from
       w+2. A read-out whose dirty flag was taken from the way state in w or
       w+1 would answer without data and lose the ADD.
     - data corruption (document gap)
     - the read-out's dirty flag is taken at its bank read from the state
       with the update records applied
     - ``a_rdo_dirty_after_write`` (rfa_cache_sva) in every bench,
       ``top_snoop::test_snoop_on_clean_line_with_one_add`` (pass), which
       sweeps the snoop around the write. On a copy that takes the flag
       from the way-state registers instead, ``rfa_cache``, ``top_snoop``,
       ``top_basic`` and ``top_faults_seed2`` pass and nothing fires. Probe
       covers on that copy found no read-out whose bank read came within
       three cycles of an OK write of its way, as expected while a read-out
       is taken only when no atomic on its line is in flight. The registers
       therefore held the dirty bit in every read-out of those runs, and no
       run shows that the fix is needed. The read-out choice in
       rfa_cache_issue refuses a way with an atomic anywhere from its issue
       to its write (``rdo_way_busy``), and the bank read of the read-out comes four
       cycles after the choice, so the last write of the way is applied to
       the registers at least three cycles before the flag is taken. No
       legal input can reach the case at the ports or in the unit bench.
       The reason lies in the pseudo-operation choice, which the tag-stage
       proof does not contain, so the guard was neither shown needed nor
       proved dead, and it stays.
   * - TP5
     - The scrub is chosen in t and taken in t+1. An allocating hit in t
       moves the candidate of t+1 onto the scrub's way, and the victim pick
       of t+1 takes it.
     - wrong quarantine (document gap)
     - the scrub is checked again at its take and dropped when its way
       changed or a miss names its set. The victim pick first also gave way
       to a scrub started in its cycle or the one before. Those vetoes were
       later proved dead and removed (the table of the registered
       pipelines), so the recheck is the only guard.
     - ``rfa_cache::scrub_start_and_victim_pick`` (pass, fails without the
       recheck at the take), ``rfa_cache::traffic_with_misses_and_scrub``
       (pass), ``a_victim_no_scrub_pin``,
       ``top_victim::test_victim_pick_under_pressure`` (pass), which drops a
       scrub take on a set's candidate once because a miss names the set
       (``c_scrub_dropped_on_candidate``). On a copy without the recheck at
       the take and without the scrub vetoes, seed 152 of that test trips
       ``a_scrub_not_on_miss_set`` at cycle 354, and with that assertion
       also left out of the copy, ``a_pinned_keeps_ownership`` at cycle 852.
       Before the vetoes were removed, the test passed without the recheck
       and nothing fired, because the pick met the scrub-pin record and gave
       way.
   * - TP6
     - After a miss timeout a snoop matches the PEND way while no chain
       exists, and a resend starts a chain whose record reads PEND. After
       FILL_DONE the chain and its joiners issue with no budget until the
       read-out. A record that reads HELD instead keeps the bound but
       answers the snoop with none of the resends, which the specification
       counts at the fill.
     - snoop bound exceeded (document gap)
     - a chain that waits for its fill is kept when a miss timeout empties
       it, so the snoop arms it and FILL_DONE counts the resends linked
       behind it
     - ``rfa_tracker::snoop_on_a_timed_out_acquire_counts_resends`` (pass,
       fails without the fix),
       ``top_hazards::test_snoop_and_resend_on_timed_out_acquire`` (pass,
       16 of its 30 trials failed without the fix), ``a_fill_chain_kept``
       (rfa_tracker_sva and the tracker proof). The tag stage first also
       reported a PEND way under a snoop wait as HELD. The top_hazards test
       allocates resends on such a way (``c_alloc_on_snoop_wait``), each
       joining the kept chain. On a copy without the HELD report that test
       passed all 30 trials and nothing fired, and only
       ``rfa_cache::miss_fill_hit`` failed, on its own check of the report.
       The same removal on the RTL before the kept chain fired
       ``a_read_unique`` in the top_hazards test. ``make formal`` task
       tracker_prove (pass) shows that no chain starts from the record of a
       PEND way (``a_no_start_on_pend_way``), so the HELD report was dead
       logic (see the guard-removal runs below). It has been removed, and
       the record of such a way now reads PEND.
   * - TP7
     - The distinct-miss target had about 2 cycles of margin in miss-buffer
       occupancy, and the registered read-out choice and fill beats could
       add a cycle each.
     - target margin (document gap)
     - beat 1 of a fill and the victim read-out are chosen one cycle ahead
       and keep their cycles
     - ``make perf-distinct-miss``: 0.127 per cycle against 0.12
   * - TP8
     - The four notes named shared signals and cycles differently
       (``tr_alloc_ok2`` against ``tr_alloc_two_ok``, the cycle from which a
       freed way is picked, what ``ca_lk_state`` holds for a read-out accept
       or yield take of I2, and a snoop-wait signal the tag stage did not
       drive).
     - document gap
     - one name per signal, the tag stage's table of what the record holds
       against the events of I3, and the snoop wait carried in
       ``ca_lk_state`` only
     - ``make lint`` and ``make elab`` of the merged ``rfa_top`` (pass)

The victim candidate was later changed to leave out the victim pick, the
snoop match and the quarantine request of its own cycle, because the worst
paths of ``make synth`` ran from the quarantine scan pointer and the update
records through those decisions into the candidate registers (-122.3 ps).
The change was written into the microarchitecture note first and reviewed in
the same way, from the notes only. The reviewer found no data corruption,
hang or wrong quarantine in the cases worked, and reported these gaps:

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 27 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TQ1
     - An IDLE snoop takes the candidate of a set in t while another way
       stays usable. In t+1 the registered candidate is SNOOPED and
       ``ca_set_usable`` is high, so the proof invariant (the candidate of a
       usable set is an unpinned INV, VALID or REACQ way) no longer holds,
       and the pipeline model still chooses the candidate from the next
       state. A pick in t that takes the candidate does the same.
     - document gap
     - the note states that the usable ways of the next state are a subset
       of those the candidate was chosen from. The proof invariant now
       excepts a candidate named by the pick or the snoop take of the cycle
       before, and the proof carries ``a_victim_line_out`` and
       ``a_one_take``. The rumur pipeline model now chooses the candidate
       from the corrected state with the lookup pin, and its pick vetoes the
       snoop take of the cycle before (MC25).
     - ``make formal`` tasks cache_tags_prove and cache_tags_cover (pass).
       ``make model`` on the changed model gives every one of its 30 runs
       its expected result (model checking note, Results). The six passing
       runs include ``pipe_2way_3line``, where a victim holds a line while
       another way of the set is usable, and the 24 runs with one rule off
       find their counterexamples again, MC20 and MC21 against the new
       guards and MC25 in ``mc25_take_veto``.
   * - TQ2
     - A snoop take in t-1 before a pick in t, a quarantine request in t
       before a pick in t+1, a way freed by a record in t and picked in
       t+1, and a candidate that the pick of its own cycle took were
       reached by no named test.
     - document gap
     - a unit test for each, run on a copy of the RTL without its guard
       (table below), and covers of the refusals by the registered snoop
       take, by the scan pointer and after a pick in the tag-stage proof
     - ``rfa_cache::snoop_take_then_victim_pick``,
       ``rfa_cache::quarantine_request_then_pick``,
       ``rfa_cache::freed_way_picked_next_cycle``,
       ``rfa_cache::acknowledged_miss_shown_again``,
       ``rfa_cache::scan_passes_clean_candidate`` (pass), cache_tags_cover
       (pass, every cover reached)
   * - TQ3
     - The snoop veto as first written compared ``co_snp_line`` with the
       tag of the registered candidate, which puts a tag select after the
       candidate select in front of the acknowledge. The ``er_quarantine``
       veto repeats what the candidate left out.
     - clock target not shown
     - the tags of the four ways of the miss set are compared with
       ``co_snp_line`` side by side with the own REACQ compare, and the
       candidate way selects the result. A compare of the set alone, which
       the reviewer offered, would refuse a pick for every snoop to the
       set. The ``er_quarantine`` veto was kept, read per way in the same
       way, because the proof and the unit testbench drove the map freely.
       No test failed without it, and it was later proved dead and removed
       (the table of the registered pipelines).
     - ``make synth`` of the whole block times these paths. On 453120f
       every path has at least +5.0 ps, and none of the five worst
       (to +53.8 ps) ends at the acknowledge or the pick
   * - TQ4
     - Four sentences of the note were stale or unclear: the candidate's
       source state in the same-cycle table, the records from which the
       read-out flag is taken, the cycle of the candidate named in the
       quarantine row, and a refusal cost given per way rather than per
       set.
     - document gap
     - reworded
     - none needed

The yield keep flag was later changed to read the next way state before the
victim pick, because the whole-block ``make synth`` of 48d8f22 missed the
clock by 119.0 ps on a path through the pick into the flag (microarchitecture
note, Same-cycle meetings). The change alters no decision. It was reviewed
from the notes and the RTL before it was accepted. The reviewer ran the
tag-stage proof once (cache_tags_prove) and nothing else, found no data
corruption or hang in the RTL change as long as quarantine bits never clear,
and reported these faults and gaps:

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 27 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - KP1
     - ``a_keep_not_on_pick`` as first written was checked also with no
       yield open, when the flag reads a stale yield index and a stale evict
       bit. The induction step starts with the evict bit set on a way that
       is not quarantined and picks that way at step 4, so cache_tags_prove
       ended UNKNOWN. The state is not reachable.
     - proof fails
     - the assertion is checked only while a yield is open or opens, in the
       proof and in the checker of rfa_cache, and the proof carries
       ``a_evict_yield_quarantined``, which the induction needs
     - ``make formal`` tasks cache_tags_prove and cache_tags_cover (pass).
       The benches ``rfa_cache``, ``top_basic``, ``top_tagstage``,
       ``top_hazards``, ``top_scrub``, ``top_snoop``, ``top_targets`` and
       ``top_faults_seed2`` passed (63 tests of 63) with the assertion in
       its first form. With the guarded form, every bench of ``make test``
       passed in a ``.ci/run`` of 453120f (309 tests of 309).
   * - KP2
     - The RTL comment said that a quarantined way is never picked. The pick
       takes one as the REACQ way of its own line, as ``a_victim_quarantine``
       allows.
     - document gap
     - the comment says that an eviction yield's way is quarantined and
       VALID, and that the pick takes a quarantined way only as the REACQ
       way of its own line
     - none needed
   * - KP3
     - The microarchitecture, formal and verification notes still described
       the flag as read after the pick, and the formal note had no
       quarantine assumption.
     - document gap
     - the notes were updated. ``make synth`` of this RTL (453120f) gives
       +5.0 ps of setup slack at the slow corner, on the path into the keep
       flag
     - none needed
   * - KP4
     - ``a_keep_not_on_pick`` is not in the proof's simulation twin, the
       quarantine assumption is asserted in neither the twin nor the unit
       bench, and no cover showed that the property is reached.
     - document gap
     - cover ``c_pick_beside_kept_yield`` in the proof. The assumption is
       asserted by ``a_quarantine_sticky`` of rfa_err in the top-level
       benches only, because the unit bench has no rfa_err. The assertion
       stays in the checker of rfa_cache.
     - cache_tags_cover (pass)
   * - KP5
     - Mutant row 44 was pointed at the new line of the same fault, but its
       eqy proof was not run again.
     - minor
     - the eqy set-up leaves the chain pin before the pick out of the match.
       The proof runs in ``make mutants``.
     - ``run_mutants.py --ids 44`` proves the row on this RTL in 810 s, after
       its old and new text were set to the whole line
   * - KP6
     - The proof's register that holds the reset of the cycle before was
       named for the quarantine map.
     - minor
     - renamed ``after_reset_reg``. ``quarantine_reg`` keeps its name.
     - none needed

The S9 compare flag of rfa_alu (``s9_cond_reg``) is now reset. ``make
netlist-check`` on the whole-block netlist of 48d8f22 failed its smoke test
on an X in bit 9 of the first old value, because the netlist selects the
forwarded value with the flag outside the valid gate (implementation note,
Netlist check). This is an X-propagation artifact of netlist simulation and
not a fault of the RTL logic. The reset was not part of the review above.
``make netlist-check`` passes on the whole-block netlist of 453120f, which
has it.

Each decision that now reads state one cycle old has its hazard handled and
asserted. The table lists the guards, the test that reaches each, and what
fired when the test was run on a copy of the RTL with the guard removed.

.. list-table::
   :header-rows: 1
   :widths: 30 30 22 18

   * - Hazard
     - Guard
     - Test
     - Without the guard
   * - two requests to one line one cycle apart
     - the tracker's I2 compare with the chain started in I3
     - ``rfa_tracker::same_line_one_and_two_cycles_apart``
     - ``a_i3_alloc``
   * - two requests to one line two cycles apart
     - the tracker's I1 compare with the chain started in I3
     - ``rfa_tracker::same_line_one_and_two_cycles_apart``
     - ``a_i3_alloc``
   * - a copy of a sequence one cycle behind its original
     - rfa_ingress turns a NEW of the (rid, seq) committed in I3 into MERGE
     - ``rfa_request::copy_behind_at_gaps``,
       ``top_cases::test_copy_gaps_and_covering_ack``
     - ``a_copy_behind_merged``
   * - a copy two cycles behind its original
     - rfa_dedupe's bypass of the commit of the cycle
     - same tests
     - ``a_commit_slot_free``, and the dedupe proof fails at step 4
   * - two requests needing the last pool entries
     - the offer leaves out the previous offer and the entry committed in the
       cycle, and the pool flag is selected by the commit in I3
     - ``rfa_request::last_pool_entries``
     - ``a_offer_free``, ``a_pool_flag_selected``, ``a_pool_flags_exact``,
       ``a_offer_backs_room``
   * - two requests needing the last tracker entry
     - the room flag for two entries, selected by the allocation in I3
     - ``rfa_request::last_tracker_entry``
     - ``a_alloc_flag_selected``
   * - immediate or replay answer with no room in I2
     - room for every flit in I1 and I2 is reserved before the head loads
     - ``rfa_request::immediate_queue_full``,
       ``rfa_request::replay_queue_full``
     - ``a_imm_reserved``, ``a_no_push_when_full``
   * - a chain end while a request to its line is in I2 or I3
     - an admitted request in I2 or the allocation in I3 holds the chain,
       and a request whose chain ended in its I1 starts a new one
     - ``rfa_tracker::chain_end_with_request_in_flight``
     - ``a_join_live_chain``
   * - a miss acknowledged after the presented miss changed
     - the acknowledge applies to the miss shown in the cycle before, and a
       new miss is shown for two cycles
     - ``rfa_tracker::miss_ack_after_the_shown_miss_changed``,
       ``rfa_tracker::armed_holds_and_set_pressure``
     - ``a_miss_ack_needs_line``, wrong miss shown
   * - a yield and a new miss on one way
     - LOST of the yield drops the way from the old chain, and the way is
       offered to a victim pick two cycles after its read-out
     - ``rfa_tracker::yield_read_out_and_new_miss_on_one_way``
     - ``a_yield_way_dropped``
   * - a snoop in I3 of an allocating request
     - the snoop match counts the pin of the I3 record as CHAIN
     - ``rfa_cache::lookup_record_follows_way``
     - ``a_snoop_sees_new_pin``
   * - a victim pick on the way of an allocated I3 record
     - the pick is vetoed
     - ``rfa_cache::victim_vetoed_by_lookup_records``
     - ``a_victim_not_on_lookup``
   * - a yield take and a snoop match on one way in one cycle
     - one hold arm per way, and rfa_coh answers the snoop from the yield's
       writeback slot
     - ``rfa_cache::yield_take_and_snoop_one_arm``,
       ``rfa_coh::snoop_in_yield_take_cycle``
     - ``a_one_arm_per_way``, ``a_snoop_sees_yield_slot``
   * - a snoop presented while the previous snoop result is pending
     - rfa_coh keeps the presented slot and the slot whose result arrives
     - ``rfa_coh::snoop_results_back_to_back``
     - ``a_snoop_result_slot``
   * - a miss buffer taken by a yield while an acknowledge is in flight
     - ``co_yld_ready`` counts the acknowledge that ``co_mb_ok`` allowed
     - ``rfa_coh::yield_and_acknowledge_share_last_buffer``
     - ``a_yield_has_slot``
   * - a writeback of the miss line starting between the compare and the
       acknowledge
     - the registered compare covers the victim and yield lines entering
       the writeback slots in the compare cycle
     - ``rfa_coh::miss_of_victim_line_waits_for_writeback``
     - ``a_acquire_clear``
   * - a read-out taken in one cycle and requested again in the next
     - the choice register drops a request that was taken
     - ``rfa_cache::readout_taken_once``
     - ``a_rdo_taken_once``
   * - a scrub taken in the cycle after its choice while an integer atomic
       picked in the choice cycle writes the same bank in S10
     - the take drops the scrub and keeps its pointer when the issue
       register holds an integer atomic
     - ``rfa_cache::scrub_rewrite_and_pick_in_one_slot``, and
       ``top_faults_seed2``, which found it
     - ``a_bank_port_single``
   * - a scrub due while an integer stream reads or writes some bank in
       every slot, so no choice finds slots 4 and 7 free on every bank, and
       a choice that does is dropped for the pick beside it (0.986 ADDs per
       cycle let one of 240 scrubs through in 8,694 cycles). The interval
       counter also reloaded at the choice, so one visit took
       SCRUB_INTERVAL + 1 cycles.
     - a scrub owed for two cycles reserves both slots on every bank four
       cycles ahead and is chosen in that cycle, no later pick takes the
       slots, and the interval counter runs freely with the visits owed
       counted
     - ``rfa_cache::scrub_wait_bounded_under_stream``,
       ``rfa_cache::scrub_interval_exact``, and the three tests of
       ``top_scrub``
     - on the earlier RTL the scrub due on the flipped line is not taken in
       500 cycles, and the pointer moves 34 times in 170 cycles at an
       interval of 4
   * - a snoop that takes the victim candidate in the cycle before the pick
     - the pick vetoes the way of the registered snoop take
     - ``rfa_cache::snoop_take_then_victim_pick``,
       ``top_tagstage::test_snoop_and_victim_pick_same_way``,
       ``top_faults_seed1``,
       ``top_victim::test_victim_pick_under_pressure``
     - ``a_victim_not_held`` in each
   * - a snoop presented for the candidate's line in the pick cycle
     - the pick vetoes a candidate whose tag equals ``co_snp_line``
     - ``rfa_cache::victim_vetoed_by_lookup_records``
     - ``a_one_take``
   * - the quarantine scan asking for the candidate in the pick cycle
     - the pick gives way to the scan pointer on a line with the
       uncorrectable-seen bit
     - ``rfa_cache::no_victim_while_quarantine_due``,
       ``top_victim::test_scan_meets_victim_pick``
     - ``a_victim_not_quarantine_due`` in each
   * - a quarantine request in the cycle before the pick, with another way
       of the set usable
     - ``ca_qrt_valid`` vetoes its way
     - ``rfa_cache::quarantine_request_then_pick``,
       ``top_victim::test_scan_meets_victim_pick``
     - ``a_victim_not_quarantine_due`` in each. In a set with one free way
       ``ca_set_usable`` already refuses the pick, and
       ``rfa_cache::no_victim_while_quarantine_due`` passes without the
       guard.
   * - a scrub started on the candidate in the pick cycle or the one before
     - none. The scrub-pin vetoes were proved dead and removed, together with
       the scrub inputs of ``rfa_cache_victim``. A scrub is dropped at its
       take when ``tr_miss_valid`` names its set, and a miss is picked in its
       second cycle shown at the earliest, so a scrub start of the pick cycle
       or the cycle before never meets a pick of its set. cache_tags_prove
       shows this at two sets of two ways with those rules as assumptions
       (``a_victim_not_on_scrub_start``, ``a_victim_no_scrub_pin``). The rules
       do not depend on the number of sets or ways, and the top-level benches
       assert them (``a_scrub_not_on_miss_set``, ``a_miss_shown_before``).
     - cache_tags_prove (pass), ``a_pick_not_on_scrub_start`` in every
       bench. No test reaches the case, as the proof says.
     - the proof does not close without the scrub rule
       (``a_victim_not_on_scrub_start`` fails its induction step). The
       recheck at the take is the guard now (TP5).
   * - a read-out accepted on the candidate in the pick cycle or the one
       before
     - none. The read-out accept vetoes were proved dead and removed, together
       with the accept inputs of ``rfa_cache_victim``. An accepted way is
       PEND, HELD or SNOOPED and no candidate of a usable set.
     - cache_tags_prove with ``a_victim_not_on_accept`` and
       ``a_rdo_record_not_on_usable`` (pass), ``a_pick_not_on_accept`` in
       every bench. ``rfa_cache::held_way_not_a_victim`` meets the accept
       beside a low ``ca_set_usable`` and passes.
     - no guard to remove. Before the removal, nothing fired without
       either veto and the whole ``rfa_cache`` bench passed.
   * - a yield taken on the candidate in the pick cycle or the one before
     - the pick vetoes the way of the take record. The same-cycle veto was
       proved dead and removed, together with the take inputs of
       ``rfa_cache_victim``.
     - ``rfa_cache::yield_take_then_victim_pick`` (the record veto alone,
       the chain of the yielded way ending in the cycle before the take),
       ``rfa_cache::yield_take_beside_victim_pick`` (the take of the pick
       cycle beside a low ``ca_set_usable``). ``top_victim`` reaches
       neither. cache_tags_prove with ``a_yield_take_not_on_usable`` and
       ``a_victim_not_on_yield_take`` (pass) for the take of the pick
       cycle, ``a_pick_not_on_yield_take`` in every bench.
     - ``a_victim_not_held`` without the record veto. Before the removal,
       the test and the whole ``rfa_cache`` bench passed without the
       same-cycle veto.
   * - a set with no usable way, whose candidate then names a pinned or
       quarantined way
     - the pick is refused while ``ca_set_usable`` is low
     - ``top_victim::test_victim_pick_under_pressure``,
       ``top_victim::test_yield_readout_meets_chain_end``
     - ``a_pinned_keeps_ownership`` in the pressure test
   * - a candidate that rfa_err shows quarantined
     - none. The ``er_quarantine`` veto was proved dead and removed, and
       ``rfa_cache_victim`` no longer has the map as an input. The candidate
       leaves out every way in ``er_quarantine`` and the way of
       ``ca_qrt_valid``, and rfa_err sets a map bit only in the cycle after
       ``ca_qrt_valid`` names the way, so a quarantined candidate belongs to a
       set with no allowed way, where ``ca_set_usable`` is low.
       cache_tags_prove shows this at two sets of two ways with the rfa_err
       rule as an assumption (``a_victim_not_quarantined``,
       ``a_victim_quarantine``). The rule and the candidate do not depend on
       the number of sets or ways, and the top-level benches assert the rule
       (``a_quarantine_requested``).
     - cache_tags_prove (pass), ``a_pick_not_quarantined`` in every bench.
       ``rfa_cache::quarantined_candidate_of_full_set`` meets a quarantined
       candidate beside a low ``ca_set_usable`` and passes.
     - the proof fails without the rfa_err rule (``a_victim_quarantine`` in
       the base case at step 2) and without the rule that a miss is shown
       twice (the same assertion at step 1, a pick in the first cycle after
       reset from the reset candidate)
   * - a candidate chosen in the cycle of a pick that took it
     - no acknowledge follows another
     - ``rfa_cache::acknowledged_miss_shown_again``
     - ``a_ack_spacing``
   * - a way freed by a record in one cycle and picked in the next
     - none needed, the candidate reads the corrected state and the
       read-out flag is taken in the pick cycle
     - ``rfa_cache::freed_way_picked_next_cycle``
     - no guard to remove. ``a_victim_line_out`` checks the read-out flag.
   * - a victim pick on the way whose yield keep flag is loaded in the same
       cycle
     - none needed, because the change alters no decision. A kept way is
       chain pinned or quarantined and VALID, and the pick takes neither.
     - cache_tags_prove, and ``c_pick_beside_kept_yield`` in
       cache_tags_cover
     - no guard to remove. The check is ``a_keep_not_on_pick``, which is
       proved.

Guard-removal runs of TP1, TP2, TP6, RT7 and the bank hold
----------------------------------------------------------

Each guard below was removed on a copy of the RTL outside the product, as a
deliberate test bug, and the named tests were run on that copy. No switch or
parameter in the product selects these copies.

.. list-table::
   :header-rows: 1
   :widths: 8 30 30 32

   * - Case
     - Removed on the copy
     - Test
     - Result on the copy
   * - TP1
     - LOST of I3 takes the way from a starting chain (the ``start_here``
       term in the chain update of ``rfa_tracker_chain``), pin veto kept
     - ``top_hazards::test_request_meets_snoop_readout_in_crowded_set``
     - ``a_chain_way_unique`` fires (two chains hold one way) and stops the
       simulation
   * - TP1
     - the same
     - ``top_hazards::test_request_meets_snoop_readout``,
       ``rfa_tracker::lost_in_i3_takes_the_way_of_a_new_chain``
     - the top-level test passes all 30 trials and nothing fires. The unit
       test fails its own check (a miss shown while set 5 had no usable
       way).
   * - TP2
     - only an admitted request holds a chain (``lk_admit`` in the I2 hold of
       ``rfa_tracker_lookup``)
     - ``top_hazards::test_retry_stream_on_timed_out_line``
     - 11 of 11 trials fail: no ADD on Y is answered within one ownership
       (318 cycles) of X's fill while the stream lasts
   * - TP2
     - the same
     - ``top_hazards::test_retry_stream_on_last_usable_way``
     - passes all 31 trials, Y first answered 71 cycles after X's GRANT as
       on the product
   * - TP2
     - the victim pick vetoed by an I2 record that hits its way, restored
       in ``rfa_cache_victim``
     - ``top_hazards::test_retry_stream_on_timed_out_line``
     - 11 of 11 trials fail as above
   * - TP2
     - the same
     - ``top_hazards::test_retry_stream_on_last_usable_way``
     - passes all 31 trials
   * - TP6
     - the HELD report of a PEND way under a snoop wait (in
       ``rfa_cache_lookup``, with its ``snp_wait_next`` input)
     - ``top_hazards`` (6 tests), ``rfa_tracker`` (15), ``rfa_cache`` (42)
     - every test passes and no checker fires, ``a_no_start_on_pend_record``
       included, except ``rfa_cache::miss_fill_hit``, which checks the
       report itself
   * - RT7
     - the drop of a chain end that names the way of the previous cycle's
       yield read-out (in ``rfa_cache_update``)
     - ``top_victim::test_yield_readout_meets_chain_end`` (361 trials), with
       ``a_chain_way_pinned``
     - passes and nothing fires
   * - RT3
     - the bank hold (the hold is never made in ``rfa_cache_issue``)
     - ``top_progress::test_integer_head_on_fadd_bank``
     - passes, with the same figures as on the product (worst integer ADD
       23 cycles), so that stimulus never needs the hold
   * - RT3
     - the same
     - ``top_progress::test_integer_head_beside_fadd_streams`` (with 64
       FADDs per requester)
     - ``a_blocked_head_issues`` fires. On the product the same test fails
       its own checks (below).

TP1. The new test sends the ADD for a fifth line of the set one or two cycles
ahead of the ADD for the snooped line, while the other three ways wait for
fills. When the read-out reads its banks in the I2 of the second ADD, the
chain of the fifth line waits for the emptied way. As read from the RTL, a
starting chain without the LOST of I3 keeps that way and asks for a line
although its set has no usable way, and the miss of the fifth line is then
given the same way. On the product the test passes all 60 trials. In 5 of them the snooped
line was acquired again ahead of the fifth line, although the fifth line's
ADD was sent one or two cycles earlier. The interface specification frees the
way for a chain that waits "when the read-out starts", a cycle the ports do not
show, so the test reports the order and does not check it.

TP2. Both guards act only when a chain ends while refused lookups name its
way in every cycle and no request can be admitted. In the older test the
entry freed by X is always taken by a request of the stream, which joins X's
chain. In the new test the chain is empty from the miss timeout on and the
tracker stays full of ADDs on Y, so X's chain ends at its fill. Without the
admission rule the refused lookups keep the chain and its pin, and with the
I2 record veto they keep the victim pick off the way, so in both copies Y waits
for as long as the stream lasts.

TP6. The tracker reads the lookup record only for a request that starts a
chain, and tracker_prove now shows that no request starts a chain from the
record of a PEND way, whatever state the record reports
(``a_no_start_on_pend_way``). Its wrapper assumes what the tag stage does: a
way is PEND from the victim pick of a miss to its fill, so a record that hits
a PEND way is a lookup of the line whose miss was acknowledged on that way, in
that cycle or before. The lemma ``a_pend_way_has_chain`` shows that this
line's chain waits for its fill on that way until FILL_DONE, because a chain
that waits for its fill is never released (``a_fill_chain_kept``). The lookup
therefore finds the chain and joins it. Two more assumptions are asserted by
the twin in every bench: a miss timeout never names the way of a chain that
asks for its line (``a_tmo_not_on_asking_chain``), and only the head of a
chain that holds its line asks to issue. The argument follows one line, its
one chain and its one acknowledged way. It does not depend on the number of
entries, sets or ways, so it holds at full size as at the proof's four entries
and two lines. The HELD report of a PEND way under a snoop wait therefore
never reached a decision and was dead logic. It has been removed from
rfa_cache_lookup together with the snoop-wait bit that it read, and
``a_no_start_on_pend_record`` (rfa_tracker_formal_sva) still checks in every
bench that no start reads a PEND record. The cover ``c_alloc_on_snoop_wait``
(rfa_cache_sva) now asks for a request allocated on a PEND way with the snoop
wait set whose record reads PEND, and ``rfa_cache::miss_fill_hit`` checks that
the lookup under the snoop wait reads PEND. On the RTL without the report,
cache_tags_prove and tracker_prove pass.

RT7. A stale chain end arrives in C+1 and is applied in C+2. A miss takes the
freed way in C+2 only if it was shown as not new in C+2, so shown since C+1.
As read from the RTL, the tracker shows the miss of a chain without a way only while
``ca_set_usable`` is high for its set, and the waiting chain of the yield sees
the freed way in ``ca_set_usable`` from C+2 at the earliest, so its pick
comes after the stale end. A pick in C+2 needs another way of the set to have
become usable at C, after the yield was taken. No test reaches that, and no
proof here covers it, because it joins the tracker's miss presentation to the
tag stage's usable flags, which the two proofs each leave free. The drop stays
in the RTL.

RT3. An FADD stream issues at most every four cycles on its granule, so four
streams on one bank fill its S12 slot in every cycle, and that slot is the
S10 write and completion slot of an integer atomic picked two cycles later.
``top_progress::test_integer_head_beside_fadd_streams`` fails on the product.
The run lasts 8,648 cycles, and 32 of the 128 integer ADDs wait past
their issue bound, 5 of them past the response bound (6,030 cycles), the
worst 6,745 cycles from its request to its answer. ``a_blocked_head_issues``
does not fire, so no held-back head was left waiting by the bank hold. As
read from the RTL, the integer heads are not held back by the bank slots but
by the completion slot, which an FADD picked two cycles earlier takes (S12
against S10). The tracker counts that slot in the head's readiness, so such
a head is never reported for the hold and waits for as long as the streams
last. The test was listed in ``dv/known_failures.txt`` until the change
described in Review of the bank hold for completion-slot conflicts, with
which it passes.

Review of the acquire order
---------------------------

The fix of RT15 orders credited resends ahead of first acquires, gives
writebacks and first acquires turns on ``m_hreq``, and splits the grant queue
into a beat queue and a message queue. It was written into the
microarchitecture note (Acquire order, Requests on m_hreq, Grant queues) and
into the interface specification (Messages, Response bound, Home-channel
errors) first. One reviewer who had no part in it read those sections with
the requirements and the plan, read no RTL, and worked the cases below
through a cycle model of the sender built from the note's rules:

- a RETRY of the resend itself, and a miss timeout while a buffer is parked,
  in the resend queue and after its resend,
- a snoop held on a buffer that waits for its resend,
- a yield writeback that takes the last free writeback slot while resends
  and first acquires wait,
- the order within each class and between the classes, the bound on the
  wait of a resend and of a writeback, and a CREDIT_GRANT or RETRY behind a
  GRANT whose victim is not yet read out,
- ``R`` at 16 CREDIT_GRANTs sent back to back with writebacks waiting, and
  reset in mid-resend.

The review found ``R`` sound at that worst case (at most 7 cycles in its
model, 9 derived) and the order within and between the classes sound. The
rows below are its findings. The note, the specification and the RTL were
fixed for every row, except where a row says otherwise. The results in the
last column are from runs on the revision that adds this section.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 27 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CO1
     - A freed buffer that last held line X is taken for line Y with both
       acquire queues empty, and its acquire leaves in the same cycle. The
       note said that the offer reads its line from ``mb_line_reg``, which
       still holds X in that cycle, so the home would grant X into the way
       tagged Y.
     - data corruption if built as written
     - the note now takes the tag from the free-buffer pick and the line
       from ``ca_mb_line`` for an acquire sent in the cycle of its
       allocation, as the RTL before did, and ``a_acquire_line`` checks
       every ACQUIRE_UNIQUE against the line of the buffer it names
     - ``a_acquire_line`` (rfa_coh_sva) in every top-level bench
   * - CO2
     - Misses acknowledged every three cycles against a home that answers
       in 10 cycles each need a first acquire and a RAM writeback. A RAM
       writeback holds two credits for six cycles, so the sender falls
       behind, ready writebacks pile up, and the writeback of one miss
       waited 60 cycles in the reviewer's model, against the ``W`` of 40
       cycles that the note gave. ``W`` was also counted from READY in one
       place and from the read-out in the other.
     - bound miss
     - writebacks start in read-out order (``u_ready_fifo``, and a direct
       writeback only while no line waits in the RAM). ``co_mb_ok`` and
       ``co_yld_ready`` are held low while four or more writebacks wait to
       start. ``W`` is counted from the read-out and derived again as 64
       cycles, so ``W + L`` is at most ``A + E``
     - ``a_backlog_bounded`` and ``a_resend_before_writeback``
       (rfa_coh_wb_sva) in every top-level bench, and ``make
       perf-distinct-miss`` (0.126 per cycle, 0.127 before the change).
       ``W`` itself is derived and not checked by a test
   * - CO3
     - The home breaks the one-answer rule and sends GRANT beats 0 and 1 of
       buffer 5 and then a RETRY of buffer 5. The beats wait for the victim
       read-out and the RETRY passes them, parks the buffer and turns the
       beats into unexpected flits. The buffer then waits for a CREDIT_GRANT
       that never comes, and a snoop of its line is held for good, taking
       one of the four snoop slots.
     - hang after a home breach
     - rfa_coh_grant counts the GRANT beats of each buffer in the beat queue,
       and a RETRY or CREDIT_GRANT taken while its buffer has one is dropped
       as unexpected, so the outcome follows arrival order. The case is
       listed in Home-channel errors
     - ``rfa_coh::retry_behind_queued_grant_dropped`` (pass)
   * - CO4
     - A miss timeout fires while the buffer is parked or in the resend
       queue. The resend leaves and the home never grants it. The requests
       that joined the chain after the timeout wait forever, against the
       specification's claim that no request waits forever on a lost grant.
     - specification gap, under a home that breaks ``L``
     - none in the RTL, because a buffer times out once, as before this
       change. The Response bound now promises RETRY only for the entries
       that wait when the timeout fires
     - no test, stated as a known issue
   * - CO5
     - Two GRANTs whose victims are still being read out fill the beat
       queue and hold all four ``s_hgnt`` credits, so the home cannot send
       a CREDIT_GRANT that it owes within ``D``. The note charged this wait
       to the home's ``D``, and nothing bounds it.
     - specification gap
     - Writeback slots are read out in the order they asked, and a
       writeback slot is loaded after at most 64 cycles of snoop read-outs
       (microarchitecture note, Read-out order), so each victim read-out has
       the wait ``V``. The Response bound counts the home's wait for a
       credit as ``G`` in every answer (Review of the read-out order)
     - ``rfa_coh::writeback_readouts_in_request_order`` (pass, fails without
       the change), ``top_readout`` (both tests pass, worst request 433
       cycles against ``B`` = 3,150 and 430 against 2,894, as the bench
       computes ``B``), ``a_wb_rdo_ahead``, ``a_snp_rdo_ahead`` and
       ``a_wb_rdo_due`` (rfa_coh_rdo_sva) in every bench. ``G`` itself is
       derived and not checked by a test
   * - CO6
     - A RETRY of a credited acquire, and a RETRY or GRANT for a buffer that
       is allocated but has not sent its acquire, were not in the error
       table. A model built from the specification could not predict them.
     - specification gap (home breaches only)
     - a buffer waits for a grant from its first acquire until an answer is
       taken. A RETRY of a credited acquire is dropped as unexpected, which
       ``mb_credited_reg`` detects. Both are in Home-channel errors
     - ``rfa_coh::retry_of_credited_acquire_dropped`` (pass)
   * - CO7
     - ``HREQ_CREDITS`` of 2 makes the resend wait grow with the number of
       miss buffers, and 1 stops every writeback, because a start needs two
       credits.
     - specification gap, hang at 1
     - the parameter table requires at least 3, and ``rfa_coh_sva`` stops
       elaboration below that
     - ``make lint`` (the checkers are elaborated with the default of 4)
   * - CO8
     - The busy-period argument said six cycles for a writeback credit where
       it is seven after the start, a free miss buffer was said to come
       within ``L`` also with RETRY, the error logged when both grant queues
       drop a flit in one cycle was not stated, and the ``R`` term did not
       give its condition on ``m_hreq`` credits.
     - document errors
     - all four corrected in the interface specification
     - none needed

Review of the bank hold for completion-slot conflicts
-----------------------------------------------------

The issue section of the microarchitecture note was changed so that the
tracker reports an oldest ready head that the completion slot keeps back,
and a reviewer who read no RTL worked cases through the note alone. The BH
rows are those findings. The last row is the run of the new check on a
copy of the RTL without the change, as a deliberate test bug.

.. list-table::
   :header-rows: 1
   :widths: 6 30 12 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test
   * - BH1
     - A hold for head Y is made in h. X becomes the oldest ready head in
       pick h, on a bank that FADD streams write in every slot, and cannot
       use Y's held slots. The next hold is made when Y's opens in h+8, and
       X issues in h+16, against the bound of 15 that the note gave.
     - bound miss
     - The note now says that claims are counted while a hold is pending
       and gives the bound as 16 picks, 12 with no hold pending. Both
       checks use 16.
     - no test targets this case
   * - BH2
     - The same as BH1 with an FADD picked in h+4. In h+6 both completion
       flags are low (integer slot taken by that FADD, FADD slot closed by
       Y's hold), the tracker read that as no room and reported nothing,
       and X's run started again. X issued in h+19.
     - bound miss
     - The tracker keeps its last claim through a pick with both flags
       low, so the run is not broken. A separate room flag would be
       cleaner, but it adds a port to rfa_cache and rfa_top.
     - no test targets this case
   * - BH3
     - The completion queue frees one entry every other cycle, so room is
       present in even picks only. Room-less picks broke the claim run,
       and a hold keeps no queue entry for its pick.
     - no bound
     - Room-less picks keep the claim, and both checks stand still in
       them. A hold now keeps a completion-queue entry for its held pick
       (BM1 below), so the held pick always has room.
     - ``rfa_cache::held_pick_keeps_room``, ``top_held_room``
   * - BH4
     - A snoop hits a line whose chain holds four queued integer ADDs
       beside four FADD streams. Each ADD needs its own hold, and the line
       leaves 66 cycles after the first held pick, against the E = 64 of
       the response bound.
     - specification gap
     - ``E`` now counts the issue wait of held operations, behind the
       bank hold and behind older ready heads (RB7 and RB8 below).
     - no test targets this case
   * - BH5
     - Four FADD streams write bank 3 in every slot. A fill or read-out
       blocked there claims slot 8, where the FADD of the previous pick
       writes, so the claim is never placed and the read-out waits for as
       long as the streams last.
     - hang-like wait
     - The claim now lies in slot 10, the first slot that no atomic picked
       so far can reach (microarchitecture note, Claims of fills and
       read-outs). Its review is given below (BC1 to BC3).
     - bench ``top_fadd_bank``, all five tests pass (results under Review of
       the claim for fills and read-outs)
   * - BH6
     - The note gave the cost of a hold as one write slot and one pick.
       A stream on the held bank loses two picks, an integer hold closes
       the FADD completion slot of one pick on every bank, and a second
       hold is made in the held pick from the issued head's last claim.
     - note only
     - The note now gives these costs.
     - ``make perf-contended-add``

The failing test of RT3 passes with the change and has left
``dv/known_failures.txt``. Before the change, a trace of that test showed
the oldest integer head kept back in 7,108 picks, 7,017 of them with the
integer completion flag low and the FADD flag set, and 6,982 of those with
no claim. Only 90 had the bank slots as the sole limit.

With the change, the benches top_progress, rfa_tracker, top_basic,
top_pipeline, top_hazards, top_targets, top_faults_seed2, top_starve and
top_scrub pass (48 tests), and so do the tracker_prove, tracker_bmc and
tracker_cover proofs. ``make perf-contended-add`` measures 1.000 ADDs per
cycle and ``make perf-hit-latency`` 13 cycles. The mutant rows 2, 3 and 4 of
rfa_tracker_pick are killed by ``rfa_tracker::few_lines_all_ops``.

The new check was run as a deliberate test bug on a copy of the RTL outside
the product, which has the tracker pick without the change and the checker
with it. No switch or parameter in the product selects that copy.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Copy
     - Test
     - Result
   * - the product before the change (claims leave out a head kept back by
       its completion slot)
     - ``top_progress::test_integer_head_beside_fadd_streams``
     - ``a_oldest_head_issues`` fires at 13,386 ns, in the 17th pick that
       keeps the first integer head back, and stops the simulation.
       ``a_blocked_head_issues`` does not fire, because no claim is made.
   * - the product
     - the same
     - passes, with 0 of 128 integer ADDs over their issue bound and the
       worst integer ADD answered 102 cycles after its request (6,745
       before the change)

Review of the read-out order
----------------------------

The read-out register of rfa_coh served snoop read-outs first and writeback
slots lowest number first. A yield read-out in slot 7 then waited from cycle
1,307 to 12,707 of a crowded-set run with a fast home while slots 0 to 4 kept
taking victim read-outs, and a LOAD was answered 10,858 cycles after it
arrived against ``B`` = 3,438. The new order, a queue of writeback slots in
request order and a writeback turn after 64 cycles of snoop read-outs, was
written into the microarchitecture note (Read-out order) and the interface
specification (Response bound) first. A reviewer who read no RTL worked the
cases through those sections. A first version with strict turns between
snoop and writeback read-outs failed ``coh_bmc`` at step 35, one writeback
turn past the held-snoop bound of 29, and was replaced before the review.
The reviewer found the queue rules (two entries in one cycle, a pop with
pushes, one entry per slot), the direct victim load, the counts of read-outs
loaded ahead and the arithmetic of ``V``, ``G``, ``A`` and ``B`` sound. The
other shared picks of rfa_coh were read for renewed requests of a lower index
that pass a waiting one (table at the end of Read-out order). Each of them
serves one request per cycle to requesters that cannot ask again within that
wait, so only the writeback read-out pick was changed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test
   * - RO1
     - The count reaches 64 while snoop read-outs hold the register, and a
       held snoop that asks next waits for one writeback turn. The held-snoop
       proofs stop below depth 64, so they could not reach the rule.
     - bound miss (proof does not reach the case)
     - ``WB_WAIT_LIMIT`` is a parameter of rfa_coh, and both held-snoop
       proofs build it with 4. The wrapper charges to the cache a cycle in
       which the writeback turn waits for room and the oldest writeback line
       is later than its allowance
     - ``coh_bmc`` and ``coh_bmc4`` pass with held-snoop bounds of 33 and
       58 cycles, one writeback turn over the 29 and 54 before. With the
       limit at 4 and the bound at 29, ``coh_bmc`` fails at step 36. Holds
       are followed to the bound when they start by cycle 11 and 10
   * - RO2
     - ``T`` counted 14 cycles for one GRANT filled ahead of a read-out and
       20 for its bank slots. Under the slot-10 claim proposed for BH5 a
       read-out waits for a stream of fills on its banks, and even one GRANT
       ahead costs about 32 cycles from presentation to take.
     - bound miss
     - The claim of fills and read-outs now takes turns (BC1), so a
       read-out held back by bank slots is taken within 34 cycles of its
       presentation, and ``T`` is 47 cycles
     - ``a_blocked_rdo_taken`` (rfa_pseudo_wait_sva) in every bench. ``T``
       itself is derived and not checked by a test
   * - RO3
     - The home can have all 16 GRANTs ready at once. The last beat waits
       for the victim read-out and then for 28 fills, while ``G`` counted
       four.
     - bound miss (derivation)
     - ``G`` is now the home's wait for a credit,
       ``V + 8 + 28F + 16 * 4 + 3`` (1,630 cycles), and ``A`` and ``B``
       were recomputed
     - derived, not checked by a test
   * - RO4
     - The note gave no reset of the writeback wait count.
     - note error
     - The note says that the count resets to zero
     - none needed

The unit test was run as a deliberate test bug on a copy of the RTL outside
the product, with the read-out pick before the change. No switch or
parameter in the product selects that copy.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Copy
     - Test
     - Result
   * - the product before the change (writeback read-outs lowest slot
       first)
     - ``rfa_coh::writeback_readouts_in_request_order``
     - fails: the victim of buffer 0, asked in cycle 23, is read out before
       the victim of buffer 1, asked in cycle 14
   * - the product with the change
     - the same test
     - passes, the two victims are read out in the order they asked

Review of the SYNC withhold count
---------------------------------

The ``s_req`` receiver holds the credit decision in the cycle a good SYNC
arrives, and a SYNC or overfill check in the cycle after a SYNC reads the
limits moved by that SYNC's step (microarchitecture note, SYNC step on
``s_req``). Before the RTL was changed, a reviewer who read no RTL worked
these rules through the interface specification and the note, with the
cases of that section, a SYNC with a parity error, a credited flit read as
a SYNC, and back-to-back SYNCs. The review found the limit arithmetic and
the range of ``O`` sound in every case it tried. The SW rows are its
findings.

.. list-table::
   :header-rows: 1
   :widths: 6 30 12 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test
   * - SW1
     - One flit is lost and seven wait in the buffer. The mesh, holding no
       credit, sends its SYNC in every cycle. With the credit held in every
       SYNC cycle, no credit is ever returned and ``s_req`` stops.
     - hang
     - A SYNC that repeats the count of a good SYNC in the cycle before
       does not hold the credit, because its step is never behind. The
       reviewer's fix (pay in the SYNC cycle and take the paid credit off
       the spare) was not taken, because it returns the credit of a freed
       buffer that the specification counts among those withheld. The
       same reviewer worked the repeat rule in a second round (a repeat
       after a held SYNC, after a cut in either direction, with a credit
       on the wire, and after a SYNC with a parity error) and found no
       fault.
     - ``rfa_link_rx::test_sync_in_every_cycle``
   * - SW2
     - The specification does not say whether ``O`` and ``R`` of a SYNC
       cycle include a step applied in that cycle, or that no credit is
       returned in the cycle after a SYNC that is not a repeat. A model
       that reads ``O`` before the step lets a second SYNC in the next
       cycle withhold 8 more, to ``O = -16``.
     - specification gap
     - The note and the specification (Corrupted SYNC on ``s_req``) give
       both rules.
     - ``rfa_link_rx::test_sync_behind_twice_in_a_row``
   * - SW3
     - A credited flit that two flips in the first slice turn into a SYNC
       arrives while the mesh still holds credits. A count ahead then
       returns up to ``8 - O`` credits that the mesh does not miss, and it
       can hold 14. The overfill drop keeps the buffer safe. This does not
       depend on the change.
     - specification gap
     - The RTL is not changed. The specification now limits its guarantee
       to SYNCs sent as SYNCs and gives the extra credits of this case.
     - no test targets this case

The repeat compare runs from the ``s_req`` count field to the credit
decision, beside the parity check of the first slice and the opcode decode
that a SYNC needs already. The receiver has not been synthesized with it.

The failing-case tests were run as a deliberate test bug on copies of the
RTL outside the product. No switch or parameter in the product selects them.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Copy
     - Test
     - Result
   * - the product before the change
     - ``top_credit_sync::test_sync_behind_as_last_credit_leaves``
     - the ACK's credit is on ``s_req_credit`` in the cycle after the SYNC,
       and ``a_owed_range`` (rfa_ingress_sva) stops the simulation at
       3,116 ns
   * - the product before the change
     - the first three tests of the ``rfa_link_rx`` bench
     - ``O`` reaches -9 in the first, the receiver owes -24 against -8 in
       the second, and in the third a flit is taken with ``O`` at 8
   * - the change with the credit held in every SYNC cycle
     - ``rfa_link_rx::test_sync_in_every_cycle``
     - the mesh holds 0 credits after 30 cycles of SYNCs, against 8
   * - the product
     - all of the above
     - pass

Review of the claim for fills and read-outs
-------------------------------------------

A fill or read-out held back by its bank slots now claims slot 10 instead
of slot 8, and when a fill and a read-out both wait, the claims take turns.
The rule was written into the microarchitecture note (Claims of fills and
read-outs) first. One reviewer who had no part in it read that section with
the stage, issue, pseudo-operation and scrub sections, the DR11 and BH rows
and the Response bound, read no RTL, and worked cases through the slots:
FADD and integer streams, a hold made in the claim cycle, holds whose writes
fall on the claimed slot, scrub reservations, a claim left unused and a
read-out claim taken by a fill.

The review found the slot arithmetic sound. No pick made up to the claim
cycle reaches slot 10, a hold is never met by a claim, the 16-pick bound of
the oldest ready head is unchanged, and a fill is taken at most 20 cycles
after it is presented under the first rule. The rows below are its findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test
   * - BC1
     - A read-out claimed only while no fill was ready, and a read-out claim
       went to any fill chosen in its choice cycle. After a reset, with 251
       ways INV, FADD streams on bank 6 and misses to about 250 new lines,
       the fills are victimless, a beat 1 claims every 11 cycles, and the
       snoop read-out of a hot line waits for all of them (about 2,760
       cycles against ``E`` = 64). The planned check restarted its count at
       every take and would not have fired.
     - bound miss
     - Claims alternate between a waiting fill and a waiting read-out, and
       in the choice cycle of a read-out claim a ready read-out goes ahead
       of a fill. A fill or read-out then waits for at most one claim of the
       other kind and is taken by p+34. The check counts the wait of each
       presented request.
     - ``a_blocked_fill_taken`` and ``a_blocked_rdo_taken``
       (rfa_pseudo_wait_sva) in every top-level bench, and the three
       cold-fill tests of ``top_bank_claim``, which pass. On the issue
       logic before the change the checkers stop all three. Without the
       checker the integer-stream test answers its snoops after 2,021 and
       1,330 cycles against ``E + V`` = 487, and both FADD tests have
       requests over ``B``. On a copy where only the turns are taken out
       (a read-out claims only while no fill waits, and a ready read-out
       never goes ahead of a fill in its claim's choice cycle), the
       integer-stream test trips ``a_blocked_rdo_taken``, and without that
       checker it passes, so the checker is what catches this fault
   * - BC2
     - ``E`` (64 cycles) covers the fill writes, held operations, read-out
       and answer of one ownership. Beside integer streams on banks 2 and 6
       both fill beats and the read-out wait for claims, about 64 cycles
       before any held operation.
     - bound miss in the derivation
     - ``E`` now counts the claim waits of the fill beats, and those of
       the beats ahead of them (RB6 below). The read-out's claim wait is
       in ``T``.
     - no test targets this case
   * - BC3
     - The scrub reservation needs slot 8 free of the FADD of the pick
       before, so beside the FADD streams of BH5 no reservation is made and
       no scrub is chosen while the streams run.
     - specification gap
     - When that FADD holds slot 8, the reservation takes slots 10 and 13 for
       a choice six cycles later. The near reservation is still taken
       whenever it is free.
     - ``top_scrub`` and ``rfa_cache::scrub_wait_bounded_under_stream``
       pass, and so does ``top_bank_claim::test_scrub_beside_fadd_streams``
       (240 corrections within 2,067 cycles of the enable, bound 2,112).
       On the issue logic before the change that test fails with
       CORR_COUNT 0 after 4,224 cycles beside the streams, and so it does
       on a copy where only the far reservation is taken out

With the change the benches below pass, and the two tests that the review
of the bank hold left failing have left ``dv/known_failures.txt``, together
with the two tests of one granule of four FADD lines. The figures are the
worst request of each test. The fill and read-out waits (cycles held back by
the bank slots alone) were read from a copy of the checker that records its
largest counts, over the first three tests only.

.. list-table::
   :header-rows: 1
   :widths: 44 18 18 20

   * - Test
     - Before
     - After
     - Bound
   * - ``top_fadd_bank::test_snoop_on_fadd_bank``
     - pass
     - 327 cycles, snoops within 75
     - ``B`` = 6,030
   * - ``top_fadd_bank::test_miss_fill_on_fadd_bank``
     - 7,044 cycles
     - 161 cycles
     - ``B`` = 6,030
   * - ``top_fadd_bank::test_victim_readout_on_fadd_bank``
     - 7,494 cycles
     - 357 cycles
     - ``B`` = 6,030
   * - ``top_fadd_bank::test_miss_beside_fadd_granule_fast_home``
     - 3,278 cycles
     - 62 cycles
     - ``B`` = 2,830 (``L`` = 20)
   * - ``top_fadd_bank::test_new_lines_between_fadds``
     - 6,935 cycles
     - 149 cycles
     - ``B`` = 6,030
   * - fill and read-out waits, first three tests
     - never taken while the streams run
     - 8 and 9 cycles
     - 34 cycles

The streams kept 0.960 to 0.997 FADDs per cycle in every test. The benches
top_fadd_bank, top_progress, top_targets, top_pipeline, top_hazards,
top_basic, top_scrub, top_starve, top_faults_seed2, top_smoke, rfa_tracker
and rfa_cache pass (96 tests). ``make perf-hit-latency`` measures 13 cycles,
``make perf-contended-add`` 1.000 ADDs per cycle and ``make
perf-distinct-miss`` 0.127 per cycle with the earlier home model, which sent
WB_ACK four cycles after the WRITEBACK.

The new check was run as a deliberate test bug on a copy of the RTL outside
the product, which has the issue logic without the change and the checker
with it. There ``a_blocked_rdo_taken`` fires at 7,416 ns in
``top_fadd_bank::test_snoop_on_fadd_bank`` and stops the simulation. The
before column comes from a second such copy without the new checker, where
the four tests of fills and read-outs fail with the figures given (32, 2, 1
and 10 requests over ``B``). No switch or parameter in the product selects
either copy. The tests of ``top_bank_claim`` were run on two more copies
with the issue logic before the change, one with the new checker and one
without it. Their results are in the verification plan (Bench top_bank_claim).
Two further copies take out one guard each: the turns of BC1 (with and
without the checker) and the far reservation of BC3. These are deliberate
test bugs outside the product.

Review of the FADD answer from S10
----------------------------------

An FADD hit was answered in cycle 15, because the FADD completed with its
write in S12. It is now answered from S10 with its old value, which S9
already has, and its write stays in S12 (microarchitecture note, Stage
numbering, ALU and Completion). The ALU result register is split into a
write group, which keeps the timing and the one-writer rule of the FADD
result slot, and a completion group loaded from S9 for every operation. No
bank, hold, claim or scrub slot moves.

We measured the FP stages first. In ``make synth SYN_DESIGN=rfa_alu
NUM_CORES=1`` of the earlier RTL, each of the three FP register stages
arrived between 1,332 and 1,369 ps at the slow corner, so two of them in one
stage would need about 2.6 ns against the 2.35 ns period, and an FADD in
three ALU stages was not pursued.

The change was written up with the cycle of every decision, the free path
of the tracker entry and the slots, and one reviewer who had no part in it
read that write-up, the requirements and the RTL, without building or
running anything. The review confirmed that the S9 status and value equal
the answer of the FP path, that the chain end of an FADD's line reaches the
cache at the earliest two cycles after the FADD's write record, that the
snoop hold counts picks and not completions, that read-outs and scrub refuse
a way with an atomic in S4 to S12, and that the completion-queue room stays
exact. It found no wrong value, hang or bound miss. Its findings are notes on
the margin and on the checks:

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 27 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FC1
     - The runs planned left out the benches in which an FADD meets a chain
       end, a snoop, a victim or an SRAM fault (top_sync, top_victim,
       top_snoop, top_reach, top_cases, top_trace and the fault seeds).
     - note
     - They were added to the runs.
     - the benches named, all pass (see below)
   * - FC2
     - The FADD's write now lands two cycles before its chain end (four
       before the change). A clean line whose first and only write is an
       FADD, snooped at the earliest chain end or taken at once by a waiting
       miss, must still write back the sum. No test aimed at that case.
     - note
     - Two tests aim at it: a snoop at every delay around the FADD of a
       clean line, and a miss that can take only the FADD's way.
     - ``top_snoop::test_snoop_on_clean_line_with_one_fadd``,
       ``top_victim::test_victim_takes_way_after_fadd`` (pass, victim pick 6
       cycles after the write)
   * - FC3
     - A copy without the FADD result slot also breaks the RTL before the
       change, so it does not show the new hazard, the answer and the entry
       free running ahead of the write. Nothing showed that the new chain-end
       check can fire.
     - note
     - A second copy takes the registers out of ``rs_free_valid`` and the
       chain end.
     - ``a_chain_end_after_fadd_write`` fires in the three new tests on that
       copy, which pass there with the checkers off (verification plan, Bench
       top_fadd_bank)
   * - FC4
     - The new check is bound in the rfa_cache unit bench, which drives chain
       ends itself and could end a chain beside an FADD in S11 or S12.
     - note
     - None needed. No unit test does so.
     - ``rfa_cache`` (42 tests pass)
   * - FC5
     - The mutant row of ``gen_fp`` was killed partly because an FADD never
       completed without it. Now the FADD completes with its old value and
       only the missing write shows the fault. The eqy run of row 25 reads
       rfa_alu.
     - note
     - Rows 23 to 25 run with top_sync built.
     - ``dv/mutants`` rows 23 to 25
   * - FC6
     - The unit-share table of the implementation note gave ``xr_*`` as the
       source of ``cp_*``.
     - note
     - It now gives ``xc_*``. The ``cp_*`` shares are unchanged.
     - not a run
   * - FC7
     - The completion group adds 172 flops and removes the 128 of the old
       value, 44 more in all.
     - note
     - None needed.
     - ``make synth SYN_DESIGN=rfa_alu``
   * - FC8
     - The pipeline model frees an entry in the cycle of its write, and the
       RTL now frees an FADD's entry in that cycle at the earliest.
     - note
     - The model-checking note says so.
     - not a run
   * - FC9
     - The ALU stand-in of the rfa_cache unit bench expected an FADD to
       complete nine cycles after its pick.
     - note
     - It drives both groups and expects every completion seven cycles after
       the pick. There is no ALU unit bench, and rfa_alu runs at the top
       level.
     - ``rfa_cache`` (42 tests pass)
   * - FC10
     - Requiring the ADD behind an FADD to be picked exactly one cycle late
       would fail whenever a hold, a claim or the scrub delays it further.
     - note
     - The test only requires that it is not picked two cycles after the
       FADD.
     - ``top_fadd_bank::test_fadd_completes_before_its_write``

With the change, ``make lint`` and ``make elab`` pass, and so do the benches
rfa_cache, top_fadd_bank, top_snoop, top_victim, top_sync, top_targets,
top_hazards, top_pipeline, top_basic, top_smoke, top_progress, top_scrub,
top_starve, top_monitor, top_reach, top_cases, top_trace, top_faults_seed1
and top_faults_seed2, 159 tests in all.
``top_targets::test_target_distinct_miss`` fails as listed in
``dv/known_failures.txt``. The proofs cache_tags_prove and cache_tags_cover
pass. Of the mutant rows in rfa_alu and rfa_cache, rows 5, 6, 7, 9, 23, 24, 43 and 45
are killed, rows 25 and 44 are proved equivalent by eqy, and row 8 is waived
and not run. ``make perf-hit-latency`` measures 13 cycles for every opcode,
FADD on 32 and 64 bits included, and ``make perf-contended-add`` 1.000 ADDs
per cycle. ``make synth SYN_DESIGN=rfa_alu NUM_CORES=1`` gives a worst setup
slack of +363.7 ps at the slow corner before placement (+363.3 ps before the
change), on an output port, and +929.5 ps from register to register. The new
completion registers are reached at 864 ps.

Review of the writeback slot turn
---------------------------------

With WB_ACK 120 cycles after each WRITEBACK, distinct misses were limited by
the writeback slot, held from the allocation of its miss buffer to its
WB_ACK, to about 136 cycles a turn and 0.119 per cycle. Three changes cut the
turn to 132 cycles (Microarchitecture, Writeback slot turn): the victim
read-out chosen ahead goes before a fill, a direct writeback goes before a
first acquire on a tie, and a direct writeback can start in the cycle the
cache returns the line. Two structural routes were set aside. A buffer taken
while its slot still waits saves one cycle and needs a second victim line per
slot in the snoop match. A second RAM row pair per slot widens the snoop
match, the RAM address and the error ROW field. More slots than buffers are
not possible with the 4-bit WRITEBACK and WB_ACK tag. One reviewer who had no
part in the change read the proposal with the present RTL, the Response
bound, Requests on m_hreq and the claim rules, and reported the rows below.
The proposal was fixed before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test
   * - ST1
     - An early start keyed on ``ca_rdo_data_valid`` alone also fires on
       snoop read-out data. With writeback slot 2 waiting for its victim and
       snoop slot 2 reading out an idle line, the WRITEBACK of slot 2 would
       carry the snoop line's data, and the victim would later be sent twice
       or never.
     - wrong value
     - The early start needs a writeback destination (``rdo_push``) and an
       empty read-out queue, and ``a_direct_start_at_head`` checks it.
     - ``top_readout::test_direct_writeback_snooped_at_once``, with the
       deliberate test bug below
   * - ST2
     - The fill wait ``F`` of 20 cycles predates the claim turns, which give
       34. A fill can also lose more than one choice to victim read-outs,
       every second cycle, so the proposed ``F`` of 21 was wrong.
     - specification gap
     - ``F`` is 34 from the claim bound, which the victim read-out never
       moves because it never takes the choice of a fill claim. ``G``,
       ``A`` and ``B`` are carried through (``G`` = 2,022, ``B`` = 102,574
       without RETRY).
     - derived, no test
   * - ST3
     - ``a_blocked_fill_taken`` counts the cycles a fill gives to a victim
       read-out too.
     - note
     - The bound of 34 holds by ST2 and is unchanged.
     - the checker in every top-level bench
   * - ST4
     - A fill that loses only to a victim read-out places a claim, which
       then goes unused and costs atomics one pick on its banks.
     - note
     - Accepted and written into the claim rules.
     - none
   * - ST5
     - The cache change adds logic in front of ``sel_kind_next`` in
       rfa_cache_issue, which was not to be timed.
     - timing
     - ``fill_go`` passes ``rdo_go`` through one AND-OR. rfa_cache was not
       synthesized.
     - rfa_cache mutant row 7, bench ``rfa_cache``
   * - ST6
     - ``acq_owed_reg`` cleared by a resend let a first acquire lose to a
       second direct writeback, and a line in its data cycle did not count
       as a waiting writeback.
     - note
     - Only a first acquire clears it, and the data cycle counts as waiting.
     - ``a_owed_acquire_first`` and ``a_owed_exclusive``
   * - ST7
     - The wait of a first acquire in the unit is in no term of ``B``.
     - specification gap
     - Counted as ``Q`` in ``A``, after the strict turns of BM5 below.
     - ``rfa_coh::first_acquire_between_writeback_starts``
   * - ST8
     - After an early start the slot is SENT only in the cycle after beat 1,
       one cycle before a WB_ACK can be taken, against two cycles before.
     - note
     - ``a_sent_after_beat1``, and the test runs with WB_ACK right after
       beat 1 and a clear HOME_ERR_LOG.
     - ``top_readout::test_direct_writeback_snooped_at_once``
   * - ST9
     - The head-cycle start of a line already started in its data cycle was
       kept off only by ``direct_beat1_reg``.
     - note
     - ``head_sent_reg`` blocks it, is reset, and is never set and cleared
       in one cycle (``a_head_sent_not_popped``).
     - the checkers in every top-level bench
   * - ST10
     - The beat-0 source of the m_hreq flit now comes from ``ca_rdo_data``
       through the flit multiplexer and parity tree.
     - timing
     - ``make synth SYN_DESIGN=rfa_coh`` gives +337.4 ps at the slow
       corner on an output port, and no path through the new source is
       among the five worst.
     - synthesis
   * - ST11
     - A test bug that drops ``head_sent_reg`` is caught by any bench, so it
       would not show that the new test reaches something new.
     - note
     - The deliberate test bug is the missing ``rdo_push`` qualifier of ST1,
       and the test counts the cycles in which it would fire.
     - ``top_readout::test_direct_writeback_snooped_at_once``
   * - ST12
     - With the first two changes alone, 1,015 of 1,025 turns take exactly
       133 cycles against a limit of 133.3, so the margin rests on the
       start in the data cycle.
     - note
     - The start in the data cycle was kept. Figures with and without it
       are below.
     - ``make perf-distinct-miss``
   * - ST13
     - The choice priority comment of rfa_cache_issue and several sentences
       of the microarchitecture note no longer held.
     - note
     - Rewritten.
     - none

With the change, ``make lint``, ``make elab``, the four proof tasks that
build rfa_coh (``coh_bmc``, ``coh_bmc4``, ``coh_order_order2`` and
``coh_order_order4``) and the rfa_coh and rfa_cache mutant rows (19 to 22
and 7, all killed) pass. The benches rfa_coh, rfa_cache, top_smoke,
top_targets, top_readout, top_bound, top_coh_hold, top_snoop,
top_snoop_fair, top_resend, top_progress, top_faults_seed1,
top_faults_seed2, top_fadd_bank, top_victim, top_scrub, top_hazards,
top_faults and top_spec pass (108 tests), apart from the hit-latency test
that was listed before. ``make perf-distinct-miss`` measures 0.122 per cycle,
and the test has left ``dv/known_failures.txt``. On a copy outside the
product without the start in the data cycle the same test measures 0.121.
``make perf-contended-add`` measures 1.000 per cycle.

The changed timing put a snoop of a clean line between a POISONED response
on a flipped granule and a later re-acquire in
``top_victim::test_victim_pick_under_pressure`` at seed 153. The unit
answered the later requests OK with the home's valid copy, as the interface
specification asks, and the serial replay of the testbench expected POISONED
and kept the value of the failed atomic in its image. The replay was fixed
(Verification plan, Checks), and the bench passes.

Review of the response bound waits
----------------------------------

The rule of the interface specification for when a tracker entry is free
again, and the Response bound, left out waits that the README listed as
known issues: the chain slot, the first acquire's wait in the unit, the
issue wait of held operations and the claim waits beside bank streams. The
specification text was rewritten from analyses of the RTL. Scratch
top-level runs of the benches named below, with monitors bound in a copy
outside the product, measured the chain slot and took apart the slowest
snoop answers. One reviewer who had no part in the text then read it with
the RTL and ran scratch benches of rfa_tracker alone. The rows are the
findings of the analyses and of that review. No RTL or checker was
changed, the benches changed only in comments and log texts, and no test
was added.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test
   * - RB1
     - A chain whose last entry frees in the cycle a snoop hold request
       matches it ends only after its hold done, and up to four other hold
       dones (three snoop slots and the yield) go first. Its slot is free
       for a flit 6 cycles after the response, against the 0 of the rule.
     - specification gap
     - The rule gives 6 cycles for the chain slot. The entry rule holds
       with a cycle to spare.
     - derived. In scratch runs of top_pipeline, top_hazards, top_bound,
       top_hold, top_fadd_bank and top_edges no tracker RETRY broke the
       rule, and in scratch tests with pending holds every RETRY arrived
       within a cycle of the response
   * - RB2
     - The tracker ends one chain per cycle, the lowest-numbered. An empty
       chain is passed over while other chains end in every cycle, and a
       later snoop hold blocks it in a cycle with no other end. A scratch
       bench of rfa_tracker alone refused two flits about 200 cycles after
       the response, with entries free and no timeout.
     - no bound
     - Fixed by the rotating end pick and the direct done of a hold on an
       empty chain (BM7 below).
     - ``rfa_tracker::empty_chain_ends_beside_a_stream_of_chains``
   * - RB3
     - The same pass-over keeps the chain's way pinned, and the
       set-pressure yield never names a chain with no operation. A miss
       to a set whose usable ways are all kept so waits for as long as the
       other chains keep ending, for example in a set with three
       quarantined ways.
     - no bound
     - Fixed with RB2. The way is back for the victim pick 71 cycles after
       the last entry is freed (BM7 below).
     - ``rfa_tracker::empty_chain_ends_beside_a_stream_of_chains``
   * - RB4
     - The room flags need two free chain slots when an atomic is admitted
       one stage ahead, also when that atomic joins a chain.
     - specification gap
     - Step 3 says that the atomic just ahead counts as taking a slot.
     - reasoned, not run
   * - RB5
     - The late GRANT of a chain that a miss timeout emptied is not seen
       at the ports as "written".
     - unclear text
     - Step 3 bounds it by the fills of ``E``.
     - none
   * - RB6
     - Up to four GRANT beats are ahead of an ownership's last beat, and
       they wait for the read-outs of their victims before their claims
       (BC2).
     - bound miss in the derivation
     - The fills of ``E`` are ``V + 8 + 4(F + 1) + 5`` = 1,148 cycles.
     - derived. In the scratch runs of top_fadd_bank and top_bank_claim
       fill beats waited at most 11 cycles for a claim and read-outs 17
   * - RB7
     - The 16 picks of the bank hold bound only the oldest ready head. A
       held operation waits behind older ready heads on other lines
       first. In the scratch runs of top_fadd_bank and top_bank_claim this
       was most of every slow snoop answer, 14 to 45 older operations.
     - bound miss in the derivation
     - ``E`` counts 64 cycles for each of up to ``N - H`` older entries.
     - derived, no test
   * - RB8
     - BH3 took the queue to free an entry every other cycle. rfa_resp
       sends one response per cycle while it has a credit, and a pick lacks
       room only after a cycle without a credit, an aged immediate response
       or a barrier response ahead of a full queue.
     - specification gap
     - Fixed by the kept entry of BM1 below, for any ``Cr``.
     - ``top_held_room`` reaches held picks that lack room on the RTL
       without BM1
   * - RB9
     - ``a_blocked_head_issues`` and ``a_oldest_head_issues`` count 16
       picks with room, so a held pick without room, which RB8 allows,
       makes them fire.
     - checker
     - Fixed with BM1 and BM4 below. A held pick always has room, and the
       checks count 18 picks.
     - every bench
   * - RB10
     - The hold request of a snoop can reach the tracker up to six cycles
       after the arm, after the last held operation has issued.
     - note
     - The read-out is asked within 13 cycles of the last issue in ``E``.
     - derived
   * - RB11
     - The snoop answer needs ``m_snprsp`` credits, and the Home-node
       protocol lets the home return them within ``L``.
     - specification gap
     - ``P`` counts the wait for late credits (BM9 below), and the
       assumption is gone.
     - ``top_slow_mesh``
   * - RB12
     - A lost ``m_rsp`` flit returns its credit only at a SYNC, which a
       busy channel does not send.
     - specification gap
     - The ``Cr`` assumption says that no ``m_rsp`` flit is lost.
     - none
   * - RB13
     - A first acquire at the head of its queue waits in the unit for
       credited acquires, the beats of a started writeback, one writeback
       start and a credit, and behind other first acquires before that.
       ``B`` counts neither wait (ST7).
     - specification gap
     - Fixed by the strict turns of BM5 below. ``Q`` counts the wait in
       ``A``.
     - ``rfa_coh::first_acquire_between_writeback_starts``
   * - RB14
     - The snoop answer figures of the README predate the FADD answer from
       S10 and the writeback slot turn.
     - note
     - On this RTL the benches give 11 answers over 64 cycles in
       top_fadd_bank (worst 84), and 2 (worst 87) and 5 (worst 124) in the
       two FADD tests of top_bank_claim. The verification plan has them.
     - ``make test``

Review of the bound mends
-------------------------

The Response bound of the interface specification left one wait uncounted,
assumed prompt ``m_snprsp`` credits and an ``m_rsp`` credit loop of at most
``RSP_CREDITS - 2`` cycles, and named two cases in which ``B`` did not hold.
Four RTL changes remove the causes, and the bound now counts every wait for
any ``Cr``. Each change that alters what one cycle decides was written up
before its RTL and read by one reviewer who had no part in it. The rows
below are the faults behind the changes and the review findings. Every test
named here was run on a copy of the RTL without its change, as a deliberate
test bug outside the product, and the failure seen there is given.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test
   * - BM1
     - A bank hold kept bank slots and a result slot for its held pick but
       no completion-queue entry. With ``m_rsp`` credits back later than
       ``RSP_CREDITS - 2`` cycles, the other picks took every entry that
       rfa_resp freed and the held pick found no room, for as long as the
       other atomics lasted (BH3, RB8).
     - no bound
     - From the cycle after a hold, and while a full claim run waits for
       its hold, every other pick leaves one entry, and the hold is made
       only where that entry is left. The held pick always has room, and
       the head issues within ``19 + S`` cycles of the first pick that held
       it back.
     - ``rfa_cache::held_pick_keeps_room`` fails on the copy (19 of 30 held
       picks without room, and ``a_hold_keeps_entry`` fires first).
       ``top_held_room`` fails on the copy (8 of 132 held picks without
       room)
   * - BM2
     - Review of BM1: an immediate response that has waited 32 cycles goes
       first, and the wait counts cycles. With credits more than 33 cycles
       apart every credit went to an aged RETRY while RETRYs kept coming,
       and no completion was sent.
     - no bound
     - A forced immediate send gives the next credited send to the normal
       order, so a waiting completion goes next (``cq_turn_reg``).
     - ``rfa_resp::slow_credits_keep_completions`` fails on the copy
       (twenty completions written after the credits ran out are not sent
       in 7,000 cycles, and ``a_completion_turn`` fires at cycle 246)
   * - BM3
     - Review of BM2: a replay read of the response pool holds back a
       capture, and a replay sent while only uncaptured entries waited made
       room for the next read. A copy of a completed request committed in
       every cycle kept a completion from capture for as long as the copies
       came.
     - no bound
     - Timeout RETRYs, replays and unforced immediate responses go only
       from an empty completion queue, so at most four replay reads hold
       back the captures of one busy period.
     - ``rfa_resp::replay_reads_keep_captures`` fails on the copy and on
       the RTL with BM2 alone (thirty completions not sent by cycle 2,000
       against a bound of 76 cycles)
   * - BM4
     - Review of BM1: the bank-claim checks counted 16 picks with room.
       A hold that waits for room can also pass the held pick of the hold
       before it and one pick beside a scrub reservation.
     - checker
     - ``a_blocked_head_issues`` and ``a_oldest_head_issues`` count 18
       picks with room and no longer assume that a held pick has room
       (RB9).
     - every bench
   * - BM5
     - A RAM writeback start never looked at a waiting first acquire. While
       the beats of a writeback kept the acquire off ``m_hreq`` further
       writebacks could start, and at seven or more ``m_hreq`` credits
       they could start every second cycle (ST7, RB13).
     - no bound
     - Any writeback start, direct or from the RAM, taken while a first
       acquire waits sets ``acq_owed_reg``, and no writeback starts while it
       is set. A first acquire is passed by at most one writeback start, and
       ``Q`` counts its wait in ``A``.
     - ``rfa_coh::first_acquire_between_writeback_starts`` fails on the
       copy (``m_hreq`` order acquire, writeback, writeback, acquire).
       ``coh_order`` finds ``a_first_passed_once`` false on the copy at
       step 16 (two miss buffers) and 15 (four)
   * - BM6
     - Review of BM5: the proposal had no test that could fail on the old
       RTL, its wait per later first acquire was too small, ``W`` had to
       be counted in cycles because the sender no longer uses every free
       cycle, and the resends had no stated limit.
     - bound miss in the derivation
     - The test above, 7 cycles per later first acquire, ``W`` of 76
       cycles and at most ``NUM_MB - 1`` resends in ``Q``. The bounded runs
       of the sender at 3 and 8 credits are scratch runs outside the
       repository and are not part of ``make formal``.
     - ``a_first_passed_once``, ``a_first_wait_bounded``
   * - BM7
     - The tracker ended the lowest-numbered empty chain. An empty chain
       was passed over while lower chains ended in every cycle, and a hold
       request took it out of the candidates, so its slot stayed taken and
       its way pinned (RB2, RB3).
     - no bound
     - The end pick starts after the last ended chain and wraps, so an
       empty chain is passed over at most 63 times. A hold on an empty
       chain with no done owed and no earlier hold sends its done in the
       next cycle and does not keep the chain. The chain slot is free again
       68 cycles after the last response, and the way 71 cycles after the
       last entry is freed.
     - ``rfa_tracker::empty_chain_ends_beside_a_stream_of_chains`` fails
       on the copy (a chain freed in cycle 120 ends in 382, against a limit
       of 185). The tracker proof fails its induction on
       ``a_end_wait_order`` with the lowest-first pick
   * - BM8
     - Review of BM7: the first end-wait check reset whenever the chain left
       the candidates, so a hold that blocked an empty chain again would not
       be seen, and the direct done had no test.
     - checker
     - ``a_end_wait_bounded`` counts from the last free, and
       ``a_empty_chain_ends``, ``a_no_done_owed_when_empty`` and the
       direct-done checks were added, with five cycle orders of hold
       requests on empty chains.
     - ``rfa_tracker::hold_requests_on_empty_chains``. On the copy it
       fails only because the done comes a cycle later there, which shows
       the new path and no hazard
   * - BM9
     - The home may return ``m_snprsp`` credits within ``L``, and the
       bound assumed them back in the cycle after each flit (RB11).
     - specification gap
     - ``P`` counts the snoop answer with late credits in ``E``, ``2L + 28``
       at four credits of each kind.
     - derived. Scratch simulations of the snoop sender alone and of the
       writeback RAM port reached the derived steps. ``top_slow_mesh`` runs
       the home with credits back after ``L``
   * - BM10
     - With late ``m_snprsp`` credits a home that keeps the Home-node
       protocol cannot answer within ``L``, because it holds an acquire of
       a snooped line, the requests behind it and a WB_ACK until the unit's
       snoop answer. ``top_slow_mesh`` saw a WB_ACK 371 cycles after its
       WRITEBACK at ``L = 120``.
     - specification gap
     - ``L`` leaves out the cycles in which the home waits for a snoop
       answer of the unit, and ``A`` and the wait for a way count them as
       ``P``. A snoop answered from a writeback slot waits for the RAM port,
       which is derived at three and four ``m_hreq`` credits only.
     - ``top_slow_mesh::test_home_credits_latest``
   * - BM11
     - ``64 * (Cr + 1)`` was short of the output wait at ``Cr = 0``, at
       one ``m_rsp`` credit, and for long credit loops.
     - bound miss in the derivation
     - ``O`` counts the queue, the forced immediate responses and the
       replay reads for any ``Cr`` and ``RSP_CREDITS``.
     - derived, and checked in sends by ``a_completion_turn`` and in
       cycles by the unit bench ``rfa_resp``
   * - BM12
     - ``MISS_TIMEOUT`` larger than ``L + D + R`` left out the ``s_hgnt``
       credit waits and the snoop answer waits that the buffer's count
       also runs through.
     - specification gap
     - The assumption is ``L + D + R + 2G + 2P``, below the reset value.
     - reasoned, not run
   * - BM13
     - ``rs_rpl_ready`` followed ``dd_cap_ready`` and kept a 1000 ps timing
       exception.
     - note
     - With BM3 it is a decode of registers of rfa_resp, and its share is
       700 ps.
     - ``make boundary-check``

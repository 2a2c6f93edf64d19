Implementation
==============

The block is synthesized and laid out with the OpenROAD flow on ASAP7 at one
clock of 2350 ps (425 MHz). Every run reads one flow configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``). A unit
is run alone by naming it, for example ``make synth SYN_DESIGN=rfa_ingress``,
and then gets the same sources and constraints as ``rfa_top``.

Constraints
-----------

Every port of ``rfa_top`` faces a register of a link partner, so the port
delays below are the whole budget outside the block. There are no false paths
and no multicycle paths.

.. list-table::
   :header-rows: 1

   * - constraint
     - maximum
     - minimum
   * - clock period
     - 2350 ps
     -
   * - input delay, every link input including ``rst_n``
     - 700 ps
     - 40 ps
   * - output delay, every link output
     - 700 ps
     - -20 ps

The link ports are the ``s_`` and ``m_`` channels, the APB pins,
``irq`` and ``rst_n``. ``rst_n`` is a synchronous reset and is timed as data.

Port delays are measured from the clock pin of one register of the block
(the first by name, RAM macros skipped) rather than from the ``clk`` port.
Before clock tree synthesis that pin sees the ideal clock edge, so synthesis
timing is unchanged. After it, every port delay moves with the insertion
delay of the tree, as the register at the far end of the port would. Measured
from the ``clk`` port, the 40 ps minimum input delay raced about 300 ps of
insertion delay in rfa_coh, and hold repair ran out of buffers on the flops
that take ``s_hgnt`` and ``s_snp`` data. Skew between the reference register
and the others is left to hold repair.

Unit budgets
~~~~~~~~~~~~

A unit synthesized or laid out alone also has ports to other units. The
constraint file splits the period on each of them between the sender and the
receiver. The sender's share is the time after the clock edge at which the
signal is valid at its port. It becomes the receiver's input delay, and the
rest of the period becomes the sender's output delay. The minimum delays are
those of the link ports. ``rfa_top`` has no such ports.

Every signal between units leaves a register of its sender or a small decode
of registers, so no decision chains across a unit boundary within a cycle,
and a share is at most 700 ps (30% of the period). A signal that leaves a
register gets the default share of 470 ps (20%), for the clock to output and
the wire. The others are named in the constraint file:

.. list-table::
   :header-rows: 1

   * - signals
     - sender to receivers
     - sender
     - receiver
     - logic in the sender
   * - every other unit port
     -
     - 470 ps
     - 1880 ps
     - none, a register output
   * - ``dq_rid``, ``dq_seq``, ``dq_ack``
     - ingress to dedupe
     - 250 ps
     - 2100 ps
     - none, a register next to the port
   * - ``lk_valid``
     - ingress to tracker, cache
     - 600 ps
     - 1750 ps
     - decode of the head register
   * - ``lk_admit``
     - ingress to tracker
     - 700 ps
     - 1650 ps
     - admission of I2 from ingress registers and the registered dedupe and
       tracker flags
   * - ``ca_yld_valid``
     - cache to coh
     - 500 ps
     - 1850 ps
     - AND of two registers
   * - ``ca_fill_ready``, ``ca_rdo_ready``
     - cache to coh
     - 700 ps
     - 1650 ps
     - registered pseudo-operation choice against the registered request
   * - ``ca_cmp_ok_int``, ``ca_cmp_ok_fp``
     - cache to tracker
     - 650 ps
     - 1700 ps
     - two room registers selected by ``is_valid`` of the tracker, so a
       feed-through of 180 ps in a unit run
   * - ``cp_*``
     - cache to resp
     - 600 ps
     - 1750 ps
     - ``xc_*`` registers of rfa_alu passed through
   * - ``dd_rpl_*``
     - dedupe to resp
     - 550 ps
     - 1800 ps
     - replay queue head
   * - ``dd_cap_ready``
     - dedupe to resp
     - 600 ps
     - 1750 ps
     - pool port arbitration
   * - ``rs_imm_ready``, ``rs_tret_ready``, ``rs_sy_cp_ready``
     - resp to ingress, tracker, sync
     - 550 ps
     - 1800 ps
     - queue room
   * - ``sy_cp_*``
     - sync to resp
     - 550 ps
     - 1800 ps
     - completion hold select
   * - ``rg_*_clear``, ``cfg_bar_stage_valid``, ``sy_stage_busy``
     - regs to err, sync, and sync to regs
     - 600 ps
     - 1750 ps
     - APB write decode, stage state
   * - ``er_*_count``
     - err to regs
     - 550 ps
     - 1800 ps
     - counter select

The capture signals of rfa_resp keep a larger share. They are a timing
exception:

.. list-table::
   :header-rows: 1

   * - signals
     - share
     - reason
   * - ``rs_cap_*``
     - 750 ps
     - read of the 68-entry completion queue by the capture pointer. rfa_dedupe
       only writes its pool RAM with them.

The boundary check below measures their arrival on the whole-block netlist.
``rs_rpl_ready`` waits for an empty completion queue, a decode of the
captured count and ``rs_cap_valid``, and takes the 700 ps of a decode.

The shares before the redesign ran up to 2,000 ps (``ca_lk_state``), because
the lookup, the dedupe class, the admission, the miss acknowledge and the
snoop match were decided across units in one cycle. The microarchitecture
note gives the registered pipelines that replace them, under Tag-stage
pipeline, Request stage (I1 to I3) and Tracker pipeline.

Hold on the ports
~~~~~~~~~~~~~~~~~

``syn/pnr_check.tcl`` looks, after routing, for a setup path (slow corner) and
a hold path (fast corner) at every data port. A port with a setup path but no
hold path fails ``make pnr``, because its minimum delay is missing. Ports with
no timing path at all (input bits that no register reads, or outputs tied to a
constant) are counted and printed.

A check that cannot run fails the target. ``pnr_check.tcl`` stops on a
missing database, constraint file, parasitics file or route log, and on a
route log without a violation count. ``summary.py`` fails on a missing metrics
file, a missing metric or corner, a line it cannot parse, and an error line in
the tool log. On the rfa_regs layout we tried a missing database, a missing
route log, a route log without a violation count, a missing metrics file, a
missing metric and a line that does not parse, and each failed.

Synthesis
---------

Yosys reads the RTL through slang, with ``SYNTHESIS`` defined, so the RAM
wrappers tile their arrays from the ``fakeram7_256x32``, ``fakeregfile_32x46``
and ``fakeregfile_64x64`` macros. Arrays of up to 4,096 bits and the queues
that are flop arrays by design are mapped to flops.

``make synth`` times the netlist before placement with OpenSTA at the slow
(WC) and fast (BC) corners. Only data pins are timed at this point, because
the reset net is not buffered until placement. Its paths are reported apart.
For ``rfa_top`` the cells and the worst slacks are also given for each unit
instance.

A unit timed alone sees its neighbours only through the unit budgets above.
A path that leaves one unit and enters another is therefore timed exactly
only in the whole-block run.

The flow reads the clock period for ABC from a ``set clk_period`` line or a
literal ``-period`` value of the constraint file. The constraint file now
names its period ``clk_period``, so ABC maps with a delay target of 2350 ps
(``Setting clock period to 2350`` in the synthesis log). Every run before
that change, including the unit runs and the earlier whole-block runs
below, was mapped without a delay target.

With the delay target, ``make synth`` of the whole block on the RTL before
the timing redesign (commit af0a807, the landed RTL of the earlier round
with the renamed period) gives 617,302 cells and 47 RAM macros, 90,611 um2,
and -1,046.7 ps of setup slack at WC, against -1,019.9 ps without it. The
worst path is the same, from ``u_cache/u_pseudo/fill_done_index`` to
``u_tracker/u_chain/u_end/tr_chain_end_valid``, so the delay target does not
change what limits the clock. We take this run as the starting point of the
redesign.

Unit runs
~~~~~~~~~

The unit runs of the redesign were made on each unit's own branch, before
the branches were merged, with a copy of the
constraint file whose shares were those of the table above. They are
figures of that branch's RTL, not of the landed revision, and they were
not run again after the merge.

.. list-table::
   :header-rows: 1

   * - make target
     - RTL
     - cells
     - area
     - worst setup slack, WC
   * - ``make synth SYN_DESIGN=rfa_ingress``
     - request-stage branch
     - 19,971
     - 2,837 um2
     - +124.3 ps (``dq_rid``)
   * - ``make synth SYN_DESIGN=rfa_dedupe``
     - request-stage branch, before the replay holds
     - 54,824
     - 10,747 um2
     - +190.7 ps (``dd_rpl_seq``)
   * - ``make synth SYN_DESIGN=rfa_cache``
     - tag-stage branch, with the earlier read-out choice and the earlier
       shares of the cache ports
     - 226,678
     - 33,888 um2
     - -378.8 ps (``co_fill_way`` to ``ca_fill_ready``), +616.8 ps between
       registers

The rfa_cache run was made before ``ca_fill_ready`` and ``ca_rdo_ready``
became decodes of the registered pseudo-operation choice and before the
keep flag of ``ca_yld_valid`` was registered.

rfa_coh was run alone at full size (16 miss buffers, 4 snoop slots) on
35ff9e7, with the new acquire order, and again on 962982b, whose rfa_coh RTL
is that of this revision with the direct writeback from the read-out data
cycle. On 962982b the worst setup path is still an output port
(``co_err_row``), and no path through the new beat-0 source of the m_hreq
flit is among the five worst paths of either corner. rfa_cache was not
synthesized after its victim read-out was put ahead of fills. No unit run of rfa_tracker was made on the redesign, so the rule that
each unit alone meets its budgets is not shown for it.

.. list-table::
   :header-rows: 1

   * - make target
     - RTL
     - cells
     - worst setup slack, WC and BC
     - worst hold slack, WC and BC
   * - ``make synth SYN_DESIGN=rfa_coh``
     - 35ff9e7, acquire order
     - 56,568
     - +337.1 ps, +408.8 ps
     - +41.2 ps, +14.5 ps
   * - ``make synth SYN_DESIGN=rfa_coh``
     - 962982b, writeback slot turn
     - 57,488
     - +337.4 ps, +408.9 ps
     - +49.5 ps, +14.5 ps

Tag-stage timing
~~~~~~~~~~~~~~~~

On 453120f the three worst paths of the whole block ran from the update
records of the tag stage through the next state of all 256 ways and a
256-to-1 select into the yield keep flag and the I2 lookup record (see Whole
block). From 7c35f05 the keep flag and the lookup record read the registers
of their own way and apply the records and decisions of the cycle to that
way alone (microarchitecture notes, One-way reads). Every cycle decides as
before, and we checked this as follows:

* Yosys's equivalence passes (``equiv_make``, ``equiv_struct``,
  ``equiv_simple``, ``equiv_induct``) compared the tag stage of 7c35f05 with
  that of 2215245, register for register, and found every output and every
  register input equal at 2 sets of 2 ways.
* Both tasks of the tag-stage proof (``cache_tags.sby`` prove and cover)
  pass.
* The benches rfa_cache, top_basic, top_tagstage, top_victim, top_snoop,
  top_hazards, top_pipeline, top_targets and top_faults_seed2 pass (77
  tests).
* Of the mutant rows in the tag-stage files, row 44 is still proved
  equivalent by ``eqy::rfa_cache_tags_keep`` and row 45 is killed by
  ``rfa_cache::miss_fill_hit``.

The cycle targets were measured again on 7c35f05:

.. list-table::
   :header-rows: 1

   * - make target
     - measured
     - target
   * - ``make perf-hit-latency``
     - 13 cycles
     - at most 14 cycles
   * - ``make perf-contended-add``
     - 1.000 per cycle
     - at least 0.9 per cycle

The unit run ``make synth SYN_DESIGN=rfa_cache NUM_CORES=2`` of 7c35f05 was
still in ABC after about two hours beside a layout and the test runs, and it
was stopped to give the machine to the CI run, so the slack of the three
paths after the change is not measured. A run of the unchanged RTL (2215245) was stopped in
ABC after 30 minutes on the loaded machine to make room for it, so the unit
has no figure from before the change either. The whole block was not
synthesized again.

rfa_dedupe was run alone again at full size (128 requesters) with the shares
of the constraint file, before and after its pool count was restructured as
the microarchitecture note gives under Pool count. The RTL of 2215245 is that
of 453120f, the whole-block run below.

.. list-table::
   :header-rows: 1

   * - make target
     - RTL
     - cells
     - area
     - worst setup slack, WC
   * - ``make synth SYN_DESIGN=rfa_dedupe``
     - 2215245, before the change
     - 72,718
     - 12,737 um2
     - -224.3 ps (``dq_rid`` to ``free_count_reg``), +25.5 ps between
       registers (``base_reg`` to ``free_count_reg``)

On 2215245 the worst I1 paths of the unit run end at ``free_count_reg``
(-224.3 ps), ``dd_pool_idx`` (-34.5 ps), ``dd_pool_ok`` (+45.6 ps),
``hold_count_reg`` (+163.1 ps) and ``pool_free_reg`` (+186.7 ps), all from
``dq_rid``. The ``dd_pool_idx`` path ends in a chain of about 16 AND-OR
cells, the lowest-set-bit search over the 256 entries written as a loop of
ifs. The search is now a tree of pairs. The run of the restructured RTL was
not finished when this revision was made, so its slack is not known.

The same endpoint has +49.4 ps in the whole-block run, 273.7 ps more than in
the unit run. ``dq_rid``, ``dq_seq`` and ``dq_ack`` enter the unit run at
their share of 250 ps. In the whole block they leave a register of
rfa_ingress, and a register of this netlist shows about 90 ps from clock to
output at WC, so the share accounts for about 160 ps of the difference. The
rest comes from the different mapping of the flat unit and the hierarchical
block and is not broken down further. Before placement the whole-block run
has no wire between the two units, which is what the share leaves room for.
The layout of rfa_dedupe at 32 requesters, with the same share and real
wires, reached -244.3 ps in clock tree synthesis, close to the unit run. We
therefore keep the share of 250 ps. A unit run that meets it leaves about
160 ps more in the whole-block synthesis.

Late frees
~~~~~~~~~~

On 3a6705e rfa_dedupe decided a late free for each of the 256 pool entries
after the release compare, and then picked the I3 entry and the replay
read entry out of them. The present RTL selects those two entries first and
compares after, as the microarchitecture note gives under Replay holds.
Every register takes the same value in every cycle as before. We checked
this as follows:

* Yosys's equivalence passes (``equiv_make``, ``equiv_simple``,
  ``equiv_induct``) compared rfa_dedupe, with its rfa_dedupe_room and
  rfa_dedupe_replay, of 3a6705e and of the present RTL, register for
  register. Every output and every register input is equal at 2
  requesters, a window of 4 and 8 pool entries, and at 4 requesters, a
  window of 8 and 16 pool entries. The passes assume only that both designs
  hold the same state, so the result does not depend on reachable states.
  With the entry-0 term of the late drop's count test removed (a deliberate
  test bug), the same check leaves ``late_drop`` unproven.
* The dedupe proof (``dedupe.sby`` prove) passes.
* The benches rfa_request, top_smoke, top_replay, top_resend, top_faults,
  top_faults_seed1, top_faults_seed2, top_edges, top_spec, top_cases and
  top_model_cases pass (90 tests). Mutant rows 37, 38 and 40, whose lines
  lie in rfa_dedupe, are still killed.
* ``make lint`` and ``make elab`` pass.

The unit was synthesized before and after, at the reduced size of the
layout (``make synth SYN_DESIGN=rfa_dedupe SYN_REDUCED=1``, 32 requesters)
and at full size (``make synth SYN_DESIGN=rfa_dedupe``). The slack of each
endpoint was read with OpenSTA from the netlist that the target left, with
its libraries and constraint file. All figures are at WC and before
placement, and the endpoint rows give the worst path from ``dq_rid``,
``dq_seq``, ``dq_ack`` or ``dq_valid``.

.. list-table::
   :header-rows: 1

   * - endpoint
     - 3a6705e, 32 requesters
     - present RTL, 32 requesters
     - 3a6705e, 128 requesters
     - present RTL, 128 requesters
   * - ``late_read_reg``
     - +494.5 ps
     - +794.4 ps
     - +484.2 ps
     - +563.8 ps
   * - ``late_drop_reg``
     - +498.7 ps
     - +784.1 ps
     - +492.8 ps
     - +529.9 ps
   * - ``hold_count_reg``
     - +516.9 ps
     - +666.9 ps
     - +627.2 ps
     - +478.2 ps
   * - ``pool_free_reg``
     - +594.9 ps
     - +746.3 ps
     - +594.5 ps
     - +547.4 ps
   * - ``orphan_reg``
     - +613.2 ps
     - +814.4 ps
     - +611.7 ps
     - +596.8 ps
   * - ``dd_pool_idx``
     - +575.3 ps
     - +663.5 ps
     - +499.6 ps
     - +470.8 ps
   * - ``dd_pool_ok``, ``dd_pool_ok_taken``
     - +476.3 ps
     - +665.2 ps
     - +500.9 ps
     - +502.3 ps
   * - ``dd_cap_ready`` (output)
     - +238.5 ps
     - +77.4 ps
     - +179.2 ps
     - +150.8 ps
   * - worst setup slack of the unit
     - +182.2 ps (``dd_rpl_rid``)
     - +77.4 ps (``dd_cap_ready``)
     - +179.2 ps (``dd_cap_ready``)
     - +150.8 ps (``dd_cap_ready``)
   * - cells
     - 58,062
     - 58,338
     - 77,668
     - 77,224
   * - area
     - 10,704.6 um2
     - 10,815.1 um2
     - 13,324.9 um2
     - 13,360.8 um2

In the present netlist at 128 requesters the late drop follows the release
walk and its buffers by six cells. Most of its path lies before that, in the
requester select, the ack distance, the walk and the buffers that carry each
walk bit to the 256 entries, so the gain at full size is smaller than at 32
requesters. At full size ``hold_count_reg`` and ``pool_free_reg`` lose
slack. The worst ``hold_count_reg`` path ends in a carry chain, so the I1
lookup enters the count as an add rather than as a select, and the worst
``pool_free_reg`` endpoint is that of entry 0, the one entry whose count
test reads the lookup.

The logic in front of ``dd_cap_ready`` did not change. In the present
netlist at 32 requesters the port hangs at the end of a chain of four
buffers that ABC built for the fan-out of the replay read. ABC maps with
the clock period as its only delay target and does not see the port's
share, so the depth of that chain varies between runs.

Whole block
~~~~~~~~~~~

``make synth`` keeps the hierarchy of ``rfa_top``, so ABC maps one module at
a time. A run takes about 50 to 75 minutes on the shared 8-core machine, and
the run of 453120f took about 155 minutes there beside six layouts and the test
runs.

.. list-table::
   :header-rows: 1

   * - RTL
     - cells
     - area
     - worst setup slack, WC
     - worst hold slack, BC
   * - before the redesign (af0a807)
     - 617,302 and 47 RAM macros
     - 90,611 um2
     - -1,046.7 ps
     - -1.4 ps
   * - first merge of the redesign (12e72f3)
     - 655,022 and 47 RAM macros
     - 93,960 um2
     - -483.8 ps
     - -1.4 ps
   * - the redesign before its last fixes (4a2b3da)
     - 655,379 and 47 RAM macros
     - 94,032 um2
     - -122.3 ps
     - -1.4 ps
   * - registered victim candidate way, keep flag after the pick (48d8f22)
     - 677,293 and 47 RAM macros
     - 96,268 um2
     - -119.0 ps
     - -1.4 ps
   * - keep flag before the pick (453120f)
     - 676,361 and 47 RAM macros
     - 96,046 um2
     - +5.0 ps
     - -1.4 ps
   * - late frees picked from every entry (3a6705e)
     - 677,926 and 47 RAM macros
     - 96,742 um2
     - -124.7 ps
     - -1.4 ps
   * - late frees from the two entries selected first (d263a3f)
     - 679,955 and 47 RAM macros
     - 96,997 um2
     - +244.2 ps
     - -1.4 ps
   * - FADD answer from S10 and writeback slot turn cuts (e10ba24)
     - 679,947 and 47 RAM macros
     - 96,892 um2
     - +244.2 ps
     - -1.4 ps

On 3a6705e the worst paths ran from the ingress head register, through
``dq_rid`` (which arrives at 140.8 ps of its 250 ps share) and the late
correction of the pool's free count, into ``late_read_reg`` (-124.7 ps) and
``late_drop_reg``. With the two late-free entries selected before the
compare (see Late frees) the worst path of the block, on d263a3f and on
e10ba24, whose RTL is that of the present revision, runs from the same
register into the hold counts of rfa_dedupe (``hold_count_reg``,
+244.2 ps). Each run took 37 to 51 minutes in Yosys beside the test runs
and unit layouts. At the fast corner the worst setup slack is +1,216.4 ps.

Per unit instance, on e10ba24:

.. list-table::
   :header-rows: 1

   * - unit instance
     - cells
     - worst setup slack WC
     - worst hold slack BC
   * - ``u_dedupe``
     - 77,359
     - +244.2 ps
     - +36.7 ps
   * - ``u_tracker``
     - 169,469
     - +373.1 ps
     - -1.4 ps
   * - ``u_cache``
     - 239,542
     - +389.3 ps
     - +23.7 ps
   * - ``u_ingress``
     - 20,456
     - +731.3 ps
     - +43.1 ps
   * - ``u_coh`` (worst of its parts, ``u_wb``)
     - 59,804 in its listed parts
     - +734.2 ps
     - +34.7 ps
   * - ``u_alu``
     - 12,157
     - +778.1 ps
     - +49.6 ps
   * - ``u_resp``
     - 81,933
     - +1,183.3 ps
     - +50.5 ps
   * - ``gen_sync.u_sync``
     - 15,068
     - +1,247.7 ps
     - +14.8 ps
   * - ``u_regs``
     - 994
     - +1,313.1 ps
     - +45.3 ps
   * - ``u_err``
     - 3,044
     - +1,617.3 ps
     - +49.7 ps

The worst paths of 453120f all start at the update records of the tag stage
(``u_cache/u_tags/u_update.upd_index``). They run through the next way state
into the keep flag of the yield (``u_yield/yield_keep_reg``, +5.0 ps), the
lookup hit (``u_lookup/ca_lk_hit``, +28.8 ps) and the lookup state
(``ca_lk_state``, +52.1 ps). The next unit is rfa_dedupe, from the ingress
head register to the pool's free count (+49.4 ps). Its I1 path fell from
+432.8 ps on 4a2b3da to +49.4 ps with the replay holds, which add an owner
compare. These margins are before placement, and the whole block is not laid
out (see Layout), so the slack after routing at full size is not known.

On 4a2b3da the worst paths ended at the victim candidate's line register,
through the next way state, the candidate pick and a 64-to-1 tag mux. The
candidate now registers only its way, and the pick reads the tag (48d8f22).
On 48d8f22 the worst path ran from ``upd_index`` through the next way state,
the victim pick and the pick's write into the next way state, into
``yield_keep_reg`` (-119.0 ps). The keep flag now reads the next way state
before the pick (453120f), as the microarchitecture note gives under
Same-cycle meetings, and the design review keeps the review of that change
(KP1 to KP6).

On the first merge (12e72f3) the worst path ran from the yield way register
through the keep check of ``ca_yld_valid`` to the same candidate registers
(-483.8 ps). Before the redesign every worst path ran from the fill-done
register of the pseudo stage through the same-cycle read-out, fill and scrub
acceptance and the tag stage's cycle view into the tracker's chain end
(-1,046.7 ps).

The negative hold slack is on the write data pins of the tracker's operand
RAM macros, which take ``al_opnd`` from the port with no logic between,
before placement adds hold buffers. The layout flow repairs hold, and no
unit laid out so far has negative hold slack after routing.

Boundary check
~~~~~~~~~~~~~~

``make boundary-check`` times every signal between two units on the
whole-block netlist that ``make synth`` left, or on ``NETLIST=<file>``. It
runs outside CI. Each net of ``rfa_top`` that joins an output of one unit to
an input of another is one signal, and bus bits are grouped by the bus name.
The arrival is taken at the slow corner, at the cells that the input pin
feeds inside the receiving unit. Each line gives the worst bit and edge of a
bus with its share from the constraint file, and a bus with two receivers
gets a line for each. The start point of the latest path is sorted into a
register, a RAM macro, a port of ``rfa_top`` or other. A start point that
is not a register, an exception, a bus past its share and a failing bus are
printed with the name of the start point.

The script reads OpenSTA's pin arrivals after one timing update of the whole
netlist, so it costs one arrival propagation and no path search. On the
netlist of 48d8f22 the arrivals of ``rs_cap_value``, ``rs_cap_status``,
``rs_rpl_ready`` and ``ca_rdo_ready`` agree with ``report_checks -through``
at the same pins.

The hierarchical synthesis flattens ``rfa_coh``, which has little logic of
its own, into ``rfa_top``. Its submodules remain as instances such as
``u_coh.u_mb``, and its own cells sit at the top level. The check counts the
top-level cells as part of ``u_coh``. It stops if a second unit is
flattened, because a top-level cell could then belong to either.

The check fails on any of these:

* an arrival later than 700 ps, or for ``rs_cap_*`` later than their
  larger share
* a signal with a share of its own in the constraint file but no timed pin
* a bit without an arrival that is neither unread nor constant
* a missing unit instance, a unit that sends or receives no signal, a net
  between units with no driver or several, or a pin that belongs to no unit
* a netlist that does not read, a cell or macro without a library (OpenSTA
  links it as a black box and warns), a missing metric, a metric or bus given
  twice, a line that ``summary.py`` cannot parse, or an error in the tool log

A bit that the receiver does not read, or that the sender ties to a
constant, has no arrival. Each line gives the number of timed, unread and
constant bits, and a bus without a timed bit is listed as not read or
constant. A bit is constant when OpenSTA's constant propagation gives every
cell it feeds in the receiver a fixed value. Any other bit without an
arrival fails the check and is listed as untimed. A bus that arrives after
its own share but within 700 ps is marked and does not fail. A start point
other than a register does not fail the check by itself, but a path from a
link port starts at its 700 ps input delay and fails on its arrival.

On the netlist of 4a2b3da we tried a truncated netlist, a unit instance that
the netlist does not contain, and copies of the metrics file with an arrival
raised past 700 ps, an exception raised past its share, an exception
removed, a bit without an arrival, a line that does not parse and a metric
removed. Each failed. We have since tried a missing or empty ``NETLIST``
and a unit netlist without ``rfa_top``. On a small hand-written netlist with
the ten unit instances we tried a missing standard-cell library, a missing
macro library, a missing constraint file and an untimed bit, and copies of
its metrics file with a unit that receives no signal, a repeated bus line
and a bus line in the earlier format. Each failed, and the hand-written
netlist showed its constant, unread and untimed bits apart.

.. list-table::
   :header-rows: 1

   * - netlist
     - buses
     - over 700 ps
     - ``rs_cap_*``
     - ``rs_rpl_ready``
     - latest other bus
     - run time
   * - 4a2b3da
     - 267
     - none
     - 687.0 ps (``rs_cap_value``)
     - 519.1 ps
     - 414.7 ps (``ca_rdo_ready``, cache to coh)
     - 51 s
   * - 48d8f22
     - 267
     - none
     - 687.0 ps (``rs_cap_value``)
     - 667.4 ps
     - 513.1 ps (``ca_rdo_ready``, cache to coh)
     - 66 s
   * - 453120f
     - 267
     - none
     - 687.0 ps (``rs_cap_value``)
     - 667.4 ps
     - 513.1 ps (``ca_rdo_ready``, cache to coh)
     - 123 s
   * - 3a6705e
     - 267
     - none
     - 687.0 ps (``rs_cap_value``)
     - 571.3 ps
     - 392.9 ps (``ca_rdo_ready``, cache to coh)
     - under 1 minute
   * - d263a3f
     - 267
     - none
     - 687.0 ps (``rs_cap_value``)
     - 630.4 ps
     - 430.2 ps (``dd_cap_ready``, dedupe to resp)
     - under 1 minute
   * - e10ba24
     - 270
     - none
     - 687.0 ps (``rs_cap_value``)
     - 630.4 ps
     - 430.2 ps (``dd_cap_ready``, dedupe to resp)
     - under 1 minute
   * - present RTL (25e0a58)
     - 270
     - none
     - 684.2 ps (``rs_cap_value``)
     - 419.9 ps, share 700 ps
     - 431.2 ps (``dd_cap_ready``, dedupe to resp)
     - under 1 minute

The rows are ``make boundary-check NETLIST=<file>`` on the netlist of
``make synth`` at each commit. On each, the exceptions arrive within
700 ps, ``rs_cap_value`` with 16 ps to spare on the present RTL, and no bus
arrives after its own share. The run time of 453120f was taken beside layouts and test runs.

On 48d8f22 and 453120f the latest path of every bus starts at a register. The latest
paths of ``rs_cap_value``, ``rs_cap_status``, ``rs_cap_rid``,
``rs_cap_seq`` and ``rs_cap_pool`` start at one register of rfa_resp, and
the first two enter rfa_dedupe at its pool ECC encoder. Two signals return to the unit they started from in
the same cycle, as their shares allow. ``rs_rpl_ready`` starts at the replay
count register of rfa_dedupe, and ``ca_rdo_ready`` starts at the read-out
set register of ``u_coh.u_rdo``. Every other bus arrives by 475 ps.

Of the 4,522 bits counted at their receivers, 91 are not read and 131 are
tied to a constant by their sender, and no bit is untimed. Two buses are not
read at all (``op_valid`` from tracker to cache and ``tr_tret_entry`` from
tracker to resp). Most of the constant bits are in ``sy_cp_value``
(103 of 128).

Layout
------

The whole block is past 40,000 cells, so ``make pnr`` lays out the units one
after another, each from the same configuration and constraints. ``make pnr
SYN_DESIGN=<unit>`` lays out one unit. A unit passes when every net is routed,
the router reports no DRC violation, and neither setup slack nor hold slack is
negative at WC or BC after routing, with parasitics extracted.

Reduced sizes
~~~~~~~~~~~~~

Five units are past 40,000 cells at full size. ``make pnr`` lays them out at
reduced sizes, passed as top parameters from ``syn/config.mk``. Each reduced
unit keeps every pick, CAM and queue of the full unit, with fewer
requesters, entries, miss buffers or sets. ``make synth`` stays at full size,
and a layout runs in a flow variant of its own (``pnr``), so it never reuses a
full-size synthesis of the same unit.

.. list-table::
   :header-rows: 1

   * - unit
     - cells at full size (whole-block run of 453120f)
     - parameters at full size
     - parameters in ``make pnr``
   * - rfa_cache
     - 245,021
     - ``NUM_SET`` 64
     - ``NUM_SET`` 8
   * - rfa_tracker
     - 168,434
     - ``NUM_ENTRY`` 64
     - ``NUM_ENTRY`` 16
   * - rfa_resp
     - 81,933
     - ``NUM_ENTRY`` 64
     - ``NUM_ENTRY`` 16
   * - rfa_coh
     - 55,410
     - ``NUM_MB`` 16, ``NUM_SNP_SLOT`` 4
     - ``NUM_MB`` 4, ``NUM_SNP_SLOT`` 2
   * - rfa_dedupe
     - 72,517
     - ``NUM_RID`` 128
     - ``NUM_RID`` 32

``NUM_ENTRY`` of rfa_resp sizes the completion queue, which holds one
completion per tracker entry and four barrier completions. ``NUM_SET`` of
rfa_cache sets the number of sets, and its submodules take their index widths
from it.

The RAM wrappers build any array of at most 4,096 bits from flops and tile
larger ones from macros. At the reduced sizes the cache data banks and the
writeback RAM fall below that limit, so the layouts of rfa_cache and rfa_coh
contain no macro of their own and time those arrays as flops. The tracker
operand RAM and the response pools stay macros. The table counts the arrays
by the wrapper rule:

.. list-table::
   :header-rows: 1

   * - unit
     - array
     - full size
     - in ``make pnr``
   * - rfa_cache
     - data, one per bank (8)
     - 256 x 73, 3 ``fakeram7_256x32`` each, 24 in all
     - 32 x 73 (2,336 bits), flops
   * - rfa_coh
     - writeback RAM
     - 32 x 270, 6 ``fakeregfile_32x46``
     - 8 x 270 (2,160 bits), flops
   * - rfa_dedupe
     - response pool, two copies
     - 256 x 140, 5 ``fakeram7_256x32`` each, 10 in all
     - unchanged, 10 macros (the pool size is not reduced)
   * - rfa_tracker
     - operand RAM
     - 64 x 266, 5 ``fakeregfile_64x64``
     - 16 x 266 (4,256 bits), 6 ``fakeregfile_32x46``
   * - rfa_resp
     - completion queue
     - 68 x 161, flops by design
     - 20 x 161, flops by design

With the two ``fakeram7_256x32`` of the barrier table in rfa_sync, the full
block has 47 macros, as the whole-block synthesis reports.

Results
~~~~~~~

The runs below use the unit budgets and the reference register, with ABC's
delay target. The rows of rfa_regs, rfa_err and rfa_sync ran with
two flow cores each on a copy of commit 453120f, and the RTL of those units is
unchanged since, so their rows hold for the present RTL. The rfa_alu row ran
with four flow cores on a copy of 9312687 (15 minutes). The rfa_resp row ran
with two flow cores on a copy of 8f7ee4c (49 minutes), the rfa_coh row with
four on a copy of 232f016 (58 minutes, peak 14.7 GB) and the rfa_tracker row
with six on a copy of b515c58 (39 minutes, peak 12.3 GB), whose RTL and
constraints are those of the present revision. rfa_tracker keeps a hold
margin of 20 ps in its timing repair, because its run on 232f016 without
one ended with -1.3 ps of hold slack at BC, on the path from the input port
``al_opnd`` into the operand RAM macro (setup +64.2 ps at WC). The rfa_ingress row ran with two flow cores on a copy of
540df39, whose RTL is that of the present revision (61 minutes, 6.7 GB). They ran on the shared 8-core machine with 23 GB of memory.

.. list-table::
   :header-rows: 1

   * - make target
     - size
     - cells
     - area
     - worst setup slack, WC and BC
     - worst hold slack, WC and BC
     - result
   * - ``make pnr SYN_DESIGN=rfa_ingress``
     - full
     - 20,491
     - 2,972 um2
     - +54.8 ps, +149.6 ps
     - +40.4 ps, +37.3 ps
     - pass
   * - ``make pnr SYN_DESIGN=rfa_regs``
     - full
     - 1,378
     - 160 um2
     - +220.2 ps, +404.8 ps
     - +54.1 ps, +37.2 ps
     - pass
   * - ``make pnr SYN_DESIGN=rfa_err``
     - full
     - 3,192
     - 443 um2
     - +319.4 ps, +399.0 ps
     - +78.2 ps, +37.3 ps
     - pass
   * - ``make pnr SYN_DESIGN=rfa_alu``
     - full
     - 11,780
     - 1,536 um2
     - +308.0 ps, +395.7 ps
     - +74.4 ps, +35.1 ps
     - pass
   * - ``make pnr SYN_DESIGN=rfa_sync``
     - full
     - 14,600
     - 2,892 um2
     - +71.8 ps, +316.0 ps
     - +60.9 ps, +15.1 ps
     - pass
   * - ``make pnr SYN_DESIGN=rfa_coh``
     - 4 miss buffers, 2 snoop slots
     - 44,320
     - 6,562 um2
     - +286.5 ps, +380.7 ps
     - +55.6 ps, +32.8 ps
     - pass
   * - ``make pnr SYN_DESIGN=rfa_resp``
     - 16 entries
     - 25,575
     - 3,376 um2
     - +23.9 ps, +381.4 ps
     - +64.0 ps, +35.3 ps
     - pass
   * - ``make pnr SYN_DESIGN=rfa_tracker``
     - 16 entries
     - 31,944
     - 4,852 um2
     - +75.7 ps, +311.6 ps
     - +44.8 ps, +11.0 ps
     - pass

``make netlist-check SYN_DESIGN=<unit> SYN_VARIANT=pnr`` passes the reset
check on the routed netlist of each unit in the table. rfa_err, rfa_regs and
rfa_sync give the same figures as their runs with the same budgets on a copy
of af0a807, because their RTL and the flow are unchanged. rfa_coh's earlier
failure in clock tree synthesis is gone with the reference register.

On the copy of 453120f three more units were started, and the machine's
23 GB of memory stopped them beside the other layouts:

* rfa_tracker at 16 entries reached detailed routing. The kernel ended it for
  memory at 8.2 GB in the first routing iteration, with 2,310 violations at
  50% of that iteration.
* rfa_cache at 8 sets was ended for memory in detailed placement. A second
  run, resumed from there, reached clock tree synthesis and was stopped by
  hand to keep memory for rfa_coh and rfa_ingress.
* rfa_dedupe at 32 requesters was ended for memory in detailed placement. A
  second run, resumed from there, was still in clock tree synthesis when
  this revision was made. Its timing repair there had reached -244.3 ps of
  setup slack at the slow corner, on the path into the pool's free count
  (``free_count_reg``), the same endpoint as its worst path in the
  whole-block synthesis (+49.4 ps). Its earlier run at 32 requesters, on the
  RTL before the redesign, had -35.2 ps after global routing on the path
  from ``dq_commit_new`` through the pool free search.

rfa_coh was also stopped for memory, by hand, at the start of detailed
routing, and its second run resumed from global routing with three flow
cores. Its detailed routing peaked at 13 GB. An earlier attempt at all ten
units, on 48d8f22, ended with no results.

Two large units were laid out again for the present revision, one at a time
with no other layout beside them, and neither finished:

* rfa_cache at 8 sets, on a copy of 77a43be (before the FADD answer from S10
  and the victim read-out change), with four flow cores. Synthesis gave
  144,090 cells. After global routing the worst setup slack at WC was
  -67.6 ps, on the path from the input ``is_valid`` to the output
  ``ca_cmp_ok_fp`` under the 550 ps share that the two outputs then had.
  An OpenROAD timing of the database after global routing, with parasitics
  estimated from placement and the 650 ps share, gives +2.5 ps, at the
  output ``ca_fill_ready``. Detailed routing was killed by the kernel for
  memory at 23.6 GB of its own, 10% into its first iteration, beside the
  whole-block synthesis, the first stages of the rfa_dedupe layout and test
  runs.
* rfa_dedupe at 32 requesters, on a copy of dd36aa2 (dedupe RTL of the
  present revision), with two flow cores. After global routing the worst
  setup slack at WC was +37.0 ps (-6.33 ps on the RTL before the late-free
  change). Detailed routing was killed by the kernel for memory at 17.6 GB,
  halfway through its first iteration with 9,549 violations, beside the
  gate-level smoke test of ``make netlist-check`` (4.2 GB).

Detailed routing of these two units needs more memory than the 23 GB of this
machine gives a single run, with four threads for rfa_cache and with two for
rfa_dedupe.

Every unit that finished has positive slack at both corners after routing.
The smallest margin is that of rfa_resp at 16 entries (+40.8 ps at WC).
The units past 40,000 cells at full size are timed at full size only by the
whole-block ``make synth``.

Earlier runs
~~~~~~~~~~~~

These runs were made before the unit budgets, with 700 ps on every port and
the minimum delays measured from the clk port.

.. list-table::
   :header-rows: 1

   * - make target
     - cells
     - area
     - worst setup slack, WC and BC
     - worst hold slack, WC and BC
     - result
   * - ``make pnr SYN_DESIGN=rfa_ingress``
     - 20,596
     - 2,811 um2
     - +372.5 ps, +733.9 ps
     - +62.2 ps, +32.7 ps
     - pass
   * - ``make pnr SYN_DESIGN=rfa_alu``
     - 13,139
     - 1,628 um2
     - +354.4 ps, +1,083.3 ps
     - +34.3 ps, +22.4 ps
     - pass
   * - ``make pnr SYN_DESIGN=rfa_err``
     - 3,336
     - 452 um2
     - +771.0 ps, +1,214.5 ps
     - +9.4 ps, +20.9 ps
     - pass
   * - ``make pnr SYN_DESIGN=rfa_regs``
     - 1,500
     - 169 um2
     - +1,105.7 ps, +1,415.9 ps
     - +6.2 ps, +22.2 ps
     - pass
   * - ``make pnr SYN_DESIGN=rfa_coh``
     -
     -
     -
     - about -298 ps before repair
     - fails in clock tree synthesis
   * - ``make pnr SYN_DESIGN=rfa_sync``
     - 15,613
     - 2,973 um2
     - +767.2 ps, +1,212.4 ps
     - +63.2 ps, +6.3 ps
     - pass

rfa_alu, rfa_err, rfa_regs and rfa_sync were laid out from a revision before
their last changes: header defaults and the build without CAS128, which leave
the default build's logic as it was, and for rfa_sync the monitor arm fix.
rfa_coh stopped in clock tree synthesis: hold repair inserted 11,265 buffers
and reached the flow's buffer limit, on the flops that take ``s_hgnt`` and
``s_snp`` data straight from the ports. The reference register above is the
fix.

Netlist check
-------------

``make netlist-check`` simulates the synthesized ``rfa_top`` netlist in Icarus
Verilog with the ASAP7 cell models and the models of the RAM macros in
``syn/models``. Two simulations are run:

* The reset check starts with every flop at X and every input at zero. Every
  valid and credit output, PREADY and ``irq`` must be known and low from the
  second cycle of reset, and every valid and credit output, PREADY, PSLVERR
  and ``irq`` must stay known for 306 cycles after reset, past the barrier
  clearing walk.
* The top-level smoke test runs unchanged on the netlist.

``NETLIST=<file>`` checks another netlist. ``make netlist-check
SYN_DESIGN=<unit>`` runs the reset check alone on a unit netlist, on the
unit's valid, credit, ready and error outputs. With ``SYN_VARIANT=pnr`` it
takes the routed netlist that ``make pnr`` left.

Both simulations pass on the netlist of the whole-block run of 4a2b3da. The
smoke test sees the hit answered in 13 cycles, as in RTL simulation. Icarus
prints three "ifnone with an edge-sensitive path" notices for the sequential
cell models. They concern the models' timing paths, which a zero-delay run
does not use. The reset check also passes on the routed netlist of each
unit in the layout results above. rfa_err has no valid or ready output, so
its check is made on ``irq``.

On the netlist of the whole-block run of 48d8f22 the reset check passes and
the smoke test fails, so ``make netlist-check`` fails. The response to the
first ADD (cycle 157) leaves with bit 9 of the old value at X. The X comes
from the S9 stage of rfa_alu, whose data registers are not reset and have
never been loaded when the first operation enters S8. The forward pick of S8
takes the S9 value only on a hit one ahead (``s9_valid_reg`` is low here),
but the synthesized logic selects between the old and computed low halves
of S9 by ``s9_cas_fail`` outside that gate, and ``s9_cas_fail`` is X because
``s9_cond_reg`` is X. The result is logically the bank row, but a select and
inputs that are all X cannot resolve in simulation. In the RTL,
``s9_cas_fail`` matters only while S9 holds an operation, so this is a
pessimism of the X simulation and not a fault of the logic.

We ran the smoke test again on the simulation that ``make netlist-check``
built, with ``s9_cond_reg`` forced to 0 until the first operation loads it.
It then passes, with a hit latency of 13 cycles and a miss latency of
146 cycles. The RTL now resets ``s9_cond_reg``. On the netlist of the
whole-block run of 453120f, which has the reset, ``make netlist-check``
passes both simulations in 534 s, and the smoke test sees a hit latency of
13 cycles and a miss latency of 146 cycles.

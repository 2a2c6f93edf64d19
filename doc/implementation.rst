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
     - 550 ps
     - 1800 ps
     - two room registers selected by ``is_valid``
   * - ``cp_*``
     - cache to resp
     - 600 ps
     - 1750 ps
     - ``xr_*`` registers of rfa_alu passed through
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

Two signals of rfa_resp keep a larger share. They are timing exceptions:

.. list-table::
   :header-rows: 1

   * - signals
     - share
     - reason
   * - ``rs_cap_*``
     - 750 ps
     - read of the 68-entry completion queue by the capture pointer. rfa_dedupe
       only writes its pool RAM with them.
   * - ``rs_rpl_ready``
     - 1000 ps
     - follows ``dd_cap_ready`` through the completion-first arbitration of
       m_rsp, so a ready comes back across a second boundary. rfa_dedupe only
       moves its replay register with it.

Both are unchanged by the redesign, and neither unit is near its limit in
the whole-block runs below (rfa_resp and rfa_dedupe keep hundreds of ps of
setup slack), but we have not measured the arrival at either port on its
own. Removing the capture term from ``rs_rpl_ready`` would cost a cycle of
hit latency, which has one cycle to spare.

The shares before the redesign ran up to 2,000 ps (``ca_lk_state``), because
the lookup, the dedupe class, the admission, the miss acknowledge and the
snoop match were decided across units in one cycle. The microarchitecture
note gives the registered pipelines that replace them.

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

The unit runs below were made before the unit budgets, with 700 ps on every
port. They were made on the shared 8-core machine with two flow cores and
other jobs beside them, so their run times are only a guide. The
negative setup slacks are on paths that run from an input port straight to
an output port, which keep 950 ps of the clock after both port delays.
``rfa_cache_tags`` is a part of rfa_cache and is timed alone only to check
its synthesis. Its worst path ends at the victim line, which rfa_cache
registers. The worst path of rfa_cache runs from the snoop line through the
snoop match, the victim pick and the lookup of one cycle to the lookup
state, and only the whole-block run times it against its real neighbours.

.. list-table::
   :header-rows: 1

   * - make target
     - cells
     - area
     - worst setup slack, WC
     - worst hold slack, BC
     - run time
   * - ``make synth SYN_DESIGN=rfa_cache_tags``
     - 155,123
     - 17,641 um2
     - -462.5 ps (``tr_miss_line`` to ``ca_vic_line``), +825.7 ps between
       registers
     - +23.2 ps
     - 60 min, 49 of them in ABC
   * - ``make synth SYN_DESIGN=rfa_cache``
     - 174,866 and 24 RAM macros
     - 28,901 um2
     - -505.6 ps (``co_snp_line`` to ``ca_lk_state``), +763.6 ps between
       registers
     - +23.2 ps
     - 82 min, 75 of them in ABC
   * - ``make synth SYN_DESIGN=rfa_tracker``
     - 163,597 and 5 RAM macros
     - 21,208 um2
     - +56.9 ps (``ca_wr_ok_int`` to a chain's queued count)
     - -10.0 ps
     - 60 min

The rfa_cache_tags run was made one change earlier, before the quarantine
scan counted its open request, which adds a few gates.

The worst setup path of the tracker runs from the cache issue limit
``ca_wr_ok_int`` through the issue pick to the queued count of a chain. The
negative hold slack is on the write data pins of the operand RAM macros,
which take ``al_opnd`` from the port with no logic between. The flow inserts
hold buffers only after placement, and the tracker has not been laid out.
The tracker run was made before the bank hold of the oldest ready head was
added, which adds a fifth age picker.

Whole block
~~~~~~~~~~~

``make synth`` keeps the hierarchy of ``rfa_top``, so ABC maps one module at
a time. Run flattened, or before the tag stage read its own set's ways only,
the block did not finish within 90 minutes in ABC. A run now takes about 50
to 75 minutes on the shared 8-core machine.

We ran it twice on this round's RTL: once on the revision before the timing
changes (8d6f52f), and once on the merged timing changes (dba5ef7: registered
issue limits and bank claim, the miss pick made for both acknowledge values,
and the tag stage with its registered victim candidates). The revision that
lands differs from dba5ef7 in one RTL line, the s_hgnt receiver without a
credit balance, and in checkers and documents.

.. list-table::
   :header-rows: 1

   * - unit instance
     - cells, 8d6f52f
     - worst setup slack WC, 8d6f52f
     - cells, dba5ef7
     - area, dba5ef7
     - worst setup slack WC, dba5ef7
     - worst hold slack BC, dba5ef7
   * - ``rfa_top``
     - 579,836 and 47 RAM macros
     - -1,013.2 ps
     - 617,674 and 47 RAM macros
     - 90,649 um2
     - -1,019.9 ps
     - -1.4 ps
   * - ``u_tracker``
     - 161,789
     - -1,013.2 ps
     - 175,004
     - 22,462 um2
     - -1,019.9 ps
     - -1.4 ps
   * - ``u_cache``
     - 177,652
     - +262.0 ps
     - 203,240
     - 31,518 um2
     - -993.6 ps
     - +23.1 ps
   * - ``u_coh``
     - 57,249
     - +339.8 ps
     - 56,095
     - 8,211 um2
     - -255.2 ps
     - +36.7 ps
   * - ``u_ingress``
     - 17,683
     - +252.3 ps
     - 18,135
     - 2,643 um2
     - -151.1 ps
     - +41.8 ps
   * - ``u_dedupe``
     - 52,056
     - +183.2 ps
     - 51,701
     - 10,509 um2
     - +115.6 ps
     - +36.7 ps
   * - ``u_alu``
     - 12,367
     - +884.5 ps
     - 12,486
     - 1,556 um2
     - +881.7 ps
     - +49.9 ps
   * - ``gen_sync.u_sync``
     - 15,115
     - +1,295.4 ps
     - 15,077
     - 2,864 um2
     - +1,201.3 ps
     - +14.9 ps
   * - ``u_resp``
     - 81,931
     - +1,380.3 ps
     - 81,942
     - 10,334 um2
     - +1,367.2 ps
     - +50.5 ps
   * - ``u_regs``
     - 994
     - +1,313.1 ps
     - 994
     - 129 um2
     - +1,313.1 ps
     - +45.3 ps
   * - ``u_err``
     - 3,000
     - +1,578.9 ps
     - 3,000
     - 423 um2
     - +1,578.9 ps
     - +50.4 ps

The slack of a unit is the worst over the register inputs inside it, so a
path that starts in another unit is charged to the unit it ends in. The
worst setup path into each unit on dba5ef7, from an OpenSTA report at WC:

.. list-table::
   :header-rows: 1

   * - unit instance
     - start
     - end
   * - ``u_tracker``
     - ``u_cache/u_pseudo/fill_done_index``
     - ``u_tracker/u_chain/u_end/tr_chain_end_valid``
   * - ``u_cache``
     - ``u_cache/u_pseudo/fill_done_index``
     - ``u_cache/u_tags/u_victim/cand_line_reg``
   * - ``u_coh``
     - ``u_cache/u_pseudo/fill_done_index``
     - ``u_coh/u_snp/rdo_pend_reg``
   * - ``u_ingress``
     - ``u_ingress/head_reg``
     - ``u_ingress/u_link_rx/g_sync.owed_reg``
   * - ``u_dedupe``
     - ``u_ingress/head_reg``
     - ``u_dedupe/slot_state_reg``
   * - ``u_resp``
     - a register of ``u_resp``
     - ``u_resp/u_link/m_par``
   * - ``u_alu``
     - ``u_alu/s9_hi_slot_reg``
     - ``u_alu/gen_fp.u_fadd/b_small_reg``
   * - ``gen_sync.u_sync``
     - ``gen_sync.u_sync/u_mon/last_rid_reg``
     - ``gen_sync.u_sync/u_link.m_par``
   * - ``u_err``
     - ``rst_n``
     - ``u_err/count_reg``
   * - ``u_regs``
     - ``s_apb_paddr``
     - ``u_regs/write_word_reg``

On 8d6f52f every worst path ran from the fill-done register of the cache's
pseudo stage through the issue logic, the tag stage and ``ca_miss_ack`` into
the tracker's miss pick and its miss line register (3,344 ps against 2,330
ps). The timing changes take the miss pick and the victim pick off that path,
but not its first half. The fill-done register still decides, through the
in-flight checks of rfa_cache_issue, which read-out, fill or scrub is
accepted in the cycle, and that acceptance is a same-cycle update of the tag
stage's cycle view. From the cycle view the path runs through the snoop
match and lookup to the registered victim candidates, to the tracker's chain
end (through the lookup result) and to the read-out requests of rfa_coh. The
fix we would try next is to apply the pseudo-operation's tag updates from a
register a cycle later, with the victim pick and the match vetoing the way
meanwhile, which changes what one cycle decides and needs a review first.
The new s_req SYNC bound in rfa_link_rx adds a path from the input buffer
head to the owed count (-151.1 ps).

The negative hold slack is the tracker's operand RAM write data again, before
placement adds hold buffers.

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
unit keeps every pick, CAM, queue and RAM wrapper of the full unit, with fewer
requesters, entries, miss buffers or sets. ``make synth`` stays at full size,
and a layout runs in a flow variant of its own (``pnr``), so it never reuses a
full-size synthesis of the same unit.

.. list-table::
   :header-rows: 1

   * - unit
     - cells at full size (whole-block run)
     - parameters at full size
     - parameters in ``make pnr``
   * - rfa_cache
     - 176,521
     - ``NUM_SET`` 64
     - ``NUM_SET`` 8
   * - rfa_tracker
     - 165,964
     - ``NUM_ENTRY`` 64
     - ``NUM_ENTRY`` 16
   * - rfa_resp
     - 81,748
     - ``NUM_ENTRY`` 64
     - ``NUM_ENTRY`` 16
   * - rfa_coh
     - 55,655
     - ``NUM_MB`` 16, ``NUM_SNP_SLOT`` 4
     - ``NUM_MB`` 4, ``NUM_SNP_SLOT`` 2
   * - rfa_dedupe
     - 52,145
     - ``NUM_RID`` 128
     - ``NUM_RID`` 32

``NUM_ENTRY`` of rfa_resp sizes the completion queue, which holds one
completion per tracker entry and four barrier completions. ``NUM_SET`` of
rfa_cache sets the number of sets, and its submodules take their index widths
from it.

Results
~~~~~~~

The runs below use the unit budgets and the reference register, three flow
cores each, one at a time, on the shared machine. Each was made on a copy of
the commit named in the table, and the RTL of each unit in it is that of
commit 8d6f52f unless a note below says otherwise.

.. list-table::
   :header-rows: 1

   * - make target
     - size
     - commit
     - cells
     - area
     - worst setup slack, WC and BC
     - worst hold slack, WC and BC
     - result
   * - ``make pnr SYN_DESIGN=rfa_regs``
     - full
     - 6a9e257
     - 1,378
     - 160 um2
     - +220.2 ps, +404.8 ps
     - +54.1 ps, +37.2 ps
     - pass
   * - ``make pnr SYN_DESIGN=rfa_alu``
     - full
     - 5e9cd9c
     - 11,818
     - 1,517 um2
     - +226.2 ps, +395.6 ps
     - +79.4 ps, +29.8 ps
     - pass

No other unit has a finished layout with the unit budgets in this revision
of the notes: not rfa_dedupe and rfa_resp at their reduced sizes, and not the
units whose RTL changes in this release. rfa_dedupe has 31,187 cells after
synthesis at ``NUM_RID`` 32. After global routing its repair left -35.2 ps of
setup slack at WC, on the path from ``dq_commit_new`` through the pool free
search to the ``dd_pool_idx`` register. That path needs about 530 ps after the
port, and the budget leaves rfa_dedupe 500 ps of it.

The worst setup path of rfa_regs ends at the ``rg_irq_clear`` output, which
now leaves 1750 ps of the cycle to rfa_err instead of 700 ps. The worst setup
path of rfa_alu runs between registers, from the S9 forwarding register into
the FP adder. With the minimum port delays measured from the clk port, clock tree
synthesis of rfa_regs found 52 hold violations. With the reference register it
found none.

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

Both simulations pass on the netlist of the whole-block run above. The smoke
test sees the hit answered in 12 cycles, as in RTL simulation. Icarus prints
three "ifnone with an edge-sensitive path" notices for the sequential cell
models; they concern the models' timing paths, which a zero-delay run does
not use. The reset check also passes on the unit netlists of rfa_ingress and
rfa_resp from ``make synth``, and on the routed netlists of rfa_regs and
rfa_alu in the results table above.

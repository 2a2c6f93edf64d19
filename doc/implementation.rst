Implementation
==============

The block is synthesized and laid out with the OpenROAD flow on ASAP7 at one
clock of 2350 ps (425 MHz). Every run reads one flow configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``). A unit
is run alone by naming it, for example ``make synth SYN_DESIGN=rfa_ingress``,
and then gets the same sources and constraints as ``rfa_top``.

Constraints
-----------

Every port of the block faces a register of a link partner, so the port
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
   * - input delay, every input including ``rst_n``
     - 700 ps
     - 40 ps
   * - output delay, every output
     - 700 ps
     - -20 ps

The minimum delays keep hold checked on every port. ``rst_n`` is a
synchronous reset and is timed as data.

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

A unit timed alone sees its neighbours only through the port delays above.
A path that leaves one unit and enters another is therefore timed correctly
only in the whole-block run.

The runs below were made on the shared 8-core machine with two flow cores
and other jobs beside them, so their run times are only a guide. The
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
the block did not finish within 90 minutes in ABC. The run below took two
hours on the shared machine. It was made on a revision before the last RTL
changes (the shared link receiver, the snoop read-out that frees its way, the
bank hold of the oldest ready head, the RETRY priority in rfa_resp, the
monitor arm delay and the later tracker pick changes), so it shows where the
block stands and is not a sign-off figure.

.. list-table::
   :header-rows: 1

   * - unit instance
     - cells
     - area
     - worst setup slack, WC
     - worst hold slack, BC
   * - ``rfa_top``
     - 581,412 and 47 RAM macros
     - 86,731 um2
     - -961.1 ps
     - -1.4 ps
   * - ``u_tracker``
     - 165,964
     - 21,223 um2
     - -961.1 ps
     - -1.4 ps
   * - ``u_cache``
     - 176,521
     - 29,001 um2
     - +170.8 ps
     - +23.8 ps
   * - ``u_resp``
     - 81,748
     - 10,312 um2
     - +1,345.4 ps
     - +50.5 ps
   * - ``u_coh``
     - 55,655
     - 8,129 um2
     - +364.2 ps
     - +36.7 ps
   * - ``u_dedupe``
     - 52,145
     - 10,519 um2
     - +177.3 ps
     - +36.7 ps
   * - ``u_ingress``
     - 17,645
     - 2,553 um2
     - +224.1 ps
     - +43.1 ps
   * - ``gen_sync.u_sync``
     - 15,703
     - 2,920 um2
     - +1,164.8 ps
     - +15.0 ps
   * - ``u_alu``
     - 12,212
     - 1,533 um2
     - +824.9 ps
     - +50.0 ps
   * - ``u_err``
     - 2,825
     - 413 um2
     - +1,598.7 ps
     - +53.9 ps
   * - ``u_regs``
     - 994
     - 129 um2
     - +1,313.1 ps
     - +45.3 ps

The worst setup path starts at the fill-done register of the cache's pseudo
stage, runs through the tag stage's next way state to the set-usable flags,
then through the tracker's miss pick to the miss line register. The tracker
timed alone saw the set-usable flags 700 ps into the cycle, and the whole
block delivers them about 1.7 ns in. Taking the set-usable flags from the
registered way state, a cycle later, is the change we would try first; it is
not made. The negative hold slack is the tracker's operand RAM write data
again, before placement adds hold buffers.

Layout
------

The whole block is past 40,000 cells, so ``make pnr`` lays out the units one
after another, each from the same configuration and constraints. ``make pnr
SYN_DESIGN=<unit>`` lays out one unit. A unit passes when every net is routed,
the router reports no DRC violation, and neither setup slack nor hold slack is
negative at WC or BC after routing, with parasitics extracted.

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
rfa_coh stops in clock tree synthesis: hold repair inserts 11,265
buffers and reaches the flow's buffer limit. The failing flops take s_hgnt
and s_snp data straight from the ports (the snoop data registers, the
writeback read-out queue and the grant queue). Their hold check compares the
40 ps minimum input delay against a clock that arrives after the tree's
insertion delay, so every such flop needs about 300 ps of delay buffers. The
minimum input delays should be given relative to the propagated clock of the
link partner, which sits on the same tree. That constraint change is not made,
and rfa_dedupe, rfa_tracker, rfa_cache and rfa_resp have not been laid out.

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
unit's valid, credit, ready and error outputs.

Both simulations pass on the netlist of the whole-block run above. The smoke
test sees the hit answered in 12 cycles, as in RTL simulation. Icarus prints
three "ifnone with an edge-sensitive path" notices for the sequential cell
models; they concern the models' timing paths, which a zero-delay run does
not use. The reset check also passes on the unit netlists of rfa_ingress and
rfa_resp.

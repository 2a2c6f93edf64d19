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

Layout
------

The whole block is past 40,000 cells, so ``make pnr`` lays out the units one
after another, each from the same configuration and constraints. ``make pnr
SYN_DESIGN=<unit>`` lays out one unit. A unit passes when every net is routed,
the router reports no DRC violation, and neither setup slack nor hold slack is
negative at WC or BC after routing, with parasitics extracted.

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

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

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - area
     - worst setup slack, WC
     - worst hold slack, BC
     - make target
   * - rfa_tracker
     - 163,597, of which 5 are RAM macros
     - 21,208 um2
     - +56.9 ps
     - -10.0 ps
     - ``make synth SYN_DESIGN=rfa_tracker``

The worst setup path of the tracker runs from the cache issue limit
``ca_wr_ok_int`` through the issue pick to the queued count of a chain. The
negative hold slack is on the write data pins of the operand RAM macros,
which take ``al_opnd`` from the port with no logic between. The flow inserts
hold buffers only after placement, and the tracker has not been laid out.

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

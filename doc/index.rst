Ribbonfish-AMO
==============

Ribbonfish-AMO is a far-atomics and synchronization unit that sits beside one
home-node slice. The reference model and the tests are written from the
interface specification, and ``make lint`` compares the testbench encodings
with the RTL's definitions header. The other documents are the engineering
notes of the design.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Document
     - Contents
   * - `Interface specification <interface.rst>`_
     - ports, flits, link protocol, requests, home-node protocol, errors,
       reset and registers
   * - `Design review <design_review.rst>`_
     - faults found in the plan, the protocol, the model checking, the
       pipeline reviews and after the RTL, their fixes, and the test or run
       that covers each one
   * - `Microarchitecture <microarchitecture.rst>`_
     - stages, state and the signals passed between the units of the top
       level
   * - `Verification plan <verification.rst>`_
     - testbench, checks, tests, cover points, mutants, what is not covered
       yet, and the trace of the specification to the tests
   * - `Model checking <model_checking.rst>`_
     - the rumur models, what they leave out, and their findings
   * - `Coverage <coverage.rst>`_
     - how code and functional coverage are taken, with the exclusions
   * - `Formal proofs <formal.rst>`_
     - what SymbiYosys proves, at which sizes and depths
   * - `Implementation <implementation.rst>`_
     - constraints and unit budgets, synthesis of the units and the whole
       block, the boundary check, unit by unit layout and the netlist check

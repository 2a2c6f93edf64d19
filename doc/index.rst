Ribbonfish-AMO
==============

Ribbonfish-AMO is a far-atomics and synchronization unit that sits beside one
home-node slice. The documents are:

* `Interface specification <interface.rst>`_: ports, flits, link protocol,
  requests, home-node protocol, errors, reset and registers
* `Design review <design_review.rst>`_: faults found in the plan, their fixes
  and the tests that cover them
* `Microarchitecture <microarchitecture.rst>`_: signals and state passed
  between the units of the top level
* `Verification <verification.rst>`_: test plan, cover points and checks
* `Model checking <model_checking.rst>`_: the rumur models and their findings
* `Coverage <coverage.rst>`_: how code and functional coverage are taken
* `Formal proofs <formal.rst>`_: what SymbiYosys proves, at which sizes and depths
* `Implementation <implementation.rst>`_: synthesis and layout constraints, unit
  by unit layout and the netlist check

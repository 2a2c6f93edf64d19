Coverage
========

We measure code coverage of the RTL with Verilator and functional coverage
with the cover points of the verification plan. Both are taken by
``make coverage`` and checked against fixed goals.

.. list-table:: Goals
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Goal
   * - line coverage of ``rtl/rfa_*.v``
     - 90% in total, after exclusions
   * - branch coverage of ``rtl/rfa_*.v``
     - 90% in total, after exclusions
   * - SystemVerilog cover properties of the bound checkers
     - every one hit at least once
   * - cover points of the verification plan
     - every bin hit

The line and branch goals are those of the requirements. They are never
lowered to fit a result. Units are reported one by one, leaf modules
included, but only the totals are gated.

How it is run
-------------

``make coverage`` runs every bench under ``dv/tests`` through
``dv/run_tests.py --coverage``. The option adds ``--coverage-line`` and
``--coverage-user`` to the Verilator build and puts every bench in its own
folder under ``build/coverage`` (``COVERAGE_BUILD``), so the plain test
builds are not touched. Toggle coverage is not built. The target is
defined in ``dv/coverage/coverage.mk``, which the top Makefile includes, and
``COVERAGE_ARGS`` (default ``-j $(JOBS)``) passes options to the runner. At the end of a run
each simulation writes ``coverage.dat``, and every bench that uses the
top-level environment writes ``coverage_<bench>.xml`` through
cocotb-coverage.

A failing test does not stop the coverage run, because ``make test`` owns
test results. The exit status of the test run and each bench's pass and fail
counts are printed with the figures, so a figure taken from failing benches
is never mistaken for a clean one.

``dv/coverage/report.py`` then does the rest:

* ``verilator_coverage --write`` merges the ``coverage.dat`` files.
* ``verilator_coverage --write-info`` turns the merged data into an lcov
  file, from which line coverage is taken.
* Branch coverage is counted from the merged points (see below).
* ``verilator_coverage --annotate`` writes annotated sources to
  ``build/coverage/report/annotated`` for reading the misses.
* ``merge_coverage`` of cocotb-coverage merges the XML files, and each cover
  point of the plan is checked bin by bin.

The whole report is also written to ``build/coverage/report/report.txt``.
The target fails when a figure misses its goal, when a bench leaves no
``coverage.dat``, when no bench compiled an RTL unit, when a cover point of the plan
has no data, when any line of the Verilator data, the lcov file or the
exclusion file cannot be parsed, and when an exclusion removes nothing.

Lines and branches in Verilator 5.052
-------------------------------------

Verilator marks each point with a type (``t=``) and a kind (``o=``). We
checked how 5.052 sorts them on small test modules before writing the
script:

* An ``if`` with a plain ``else``, or with no ``else``, gives two points of
  type ``branch`` (kinds ``if`` and ``else``). The ``else`` point exists even
  when the source has no ``else``.
* The arms of an ``if`` / ``else if`` / ``else`` chain are points of type
  ``line`` with kinds ``elsif``, ``if`` and ``else``.
* Every ``case`` item, ``default`` included, is a point of type ``line`` with
  kind ``case``. A ``case`` without ``default`` gets no point for the
  unmatched value.
* Both results of ``?:`` are points of type ``branch`` (kinds ``cond_then``
  and ``cond_else``).
* Procedural blocks are points of type ``line`` with kind ``block``.

So the type field alone does not tell branches from lines, and the summary
that ``verilator_coverage`` prints under "branch" misses case items and
``if`` chains. The ``BRDA`` records of its lcov output are not a branch
metric either, because they list every point of a source line that holds
more than one, blocks included. We therefore count branches ourselves from
the kind field. A branch is one point of kind ``if``, ``else``, ``elsif``,
``case``, ``cond_then`` or ``cond_else``, that is every arm of every ``if``,
``case`` and ``?:``. A point kind that the script does not know stops the
report.

A line is a source line that carries at least one point in the lcov
``DA`` records, and it is hit when one of its points was hit. Both figures
merge the instances of a module, so an arm counts as hit when any instance
took it. Only ``rtl/rfa_*.v`` is measured. The bound checkers in
``rtl/sva`` and the include file are left out. The synthesis side of the
``ifndef SYNTHESIS`` blocks in the RAM wrappers (the macro arrays) is never
compiled for simulation, so it carries no points. A unit with no points at
all, such as ``rfa_top`` (instances and continuous assigns only), is listed
as having nothing to measure. A unit that no bench compiled fails the
target.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion per line: the RTL file,
text that matches exactly one line where the excluded range starts, text of
the line where it ends (empty for a single line) and the reason. Text is
used instead of line numbers so that an edit elsewhere in the file does not
move the range. An excluded range takes its lines and branch arms out of
both the hit and the total counts. An exclusion needs a reason of a few
words, and one that matches no line or removes no point fails the target.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 22 28 50

   * - File
     - Range
     - Reason
   * - ``rfa_secded_enc.v``
     - function ``cover_mask``
     - constant function that sets the check-bit masks at elaboration, so it
       never runs in simulation
   * - ``rfa_secded_dec.v``
     - function ``data_position``
     - constant function that places the data bits at elaboration, so it
       never runs in simulation

No other line or arm is excluded, so every other miss counts against the
goals.

Results
-------

The figures below come from one run of ``make coverage`` (with
``COVERAGE_ARGS="-j 2 --make-jobs 1"``) on the tree as the units were being
integrated. The test run behind them had 104 tests passing and 20 failing,
and ``top_cases``, ``top_min`` and ``top_sync`` stopped early on an assertion.
Three SECDED unit benches did not build, because an RTL file was being
edited during the run, and the ``top_model_cases`` bench was added after the
run had started, so neither left data. The target therefore failed, and the
figures will move as the top-level benches come up.

.. list-table:: Code coverage by unit
   :header-rows: 1
   :widths: 28 24 24

   * - Unit
     - Lines
     - Branches
   * - ``rfa_alu``
     - 174/174 (100.0%)
     - 127/128 (99.2%)
   * - ``rfa_alu_fadd``
     - 79/86 (91.9%)
     - 59/66 (89.4%)
   * - ``rfa_cache``
     - 280/280 (100.0%)
     - 73/73 (100.0%)
   * - ``rfa_cache_issue``
     - 68/68 (100.0%)
     - 29/29 (100.0%)
   * - ``rfa_cache_tags``
     - 323/325 (99.4%)
     - 164/175 (93.7%)
   * - ``rfa_coh``
     - 184/192 (95.8%)
     - 95/101 (94.1%)
   * - ``rfa_coh_snp``
     - 152/156 (97.4%)
     - 75/77 (97.4%)
   * - ``rfa_coh_wb``
     - 173/179 (96.6%)
     - 48/50 (96.0%)
   * - ``rfa_credit_cnt``
     - 11/11 (100.0%)
     - 5/5 (100.0%)
   * - ``rfa_dedupe``
     - 123/123 (100.0%)
     - 52/52 (100.0%)
   * - ``rfa_err``
     - 85/108 (78.7%)
     - 22/30 (73.3%)
   * - ``rfa_fifo``
     - 24/24 (100.0%)
     - 15/15 (100.0%)
   * - ``rfa_ingress``
     - 77/77 (100.0%)
     - 29/29 (100.0%)
   * - ``rfa_ram_1r1w``
     - 21/22 (95.5%)
     - 10/12 (83.3%)
   * - ``rfa_ram_sp``
     - 22/22 (100.0%)
     - 12/12 (100.0%)
   * - ``rfa_regs``
     - 70/79 (88.6%)
     - 42/53 (79.2%)
   * - ``rfa_resp``
     - 94/94 (100.0%)
     - 34/35 (97.1%)
   * - ``rfa_sync``
     - 109/118 (92.4%)
     - 46/53 (86.8%)
   * - ``rfa_sync_mon``
     - 24/25 (96.0%)
     - 11/13 (84.6%)
   * - ``rfa_tracker``
     - 379/384 (98.7%)
     - 193/197 (98.0%)
   * - ``rfa_tracker_age``
     - 12/12 (100.0%)
     - 6/6 (100.0%)
   * - ``rfa_tracker_opnd``
     - 23/23 (100.0%)
     - 4/4 (100.0%)
   * - total
     - 2507/2582 (97.1%)
     - 1151/1215 (94.7%)

``rfa_top``, ``rfa_parity_gen`` and ``rfa_parity_chk`` have no points, and
the SECDED encoder and decoder have none left after the exclusions.

Both totals are above the 90% goal. The largest gaps are these:

* ``rfa_err``: the writeback-slot and barrier error logs, counter
  saturation, home-node error logging and line quarantine are never reached.
  Home-channel errors are not driven by any test yet.
* ``rfa_regs``: the counter-clear writes, ``ERR_LOG`` and ``HOME_ERR_LOG``
  clears, ``BAR_STAGE`` writes and ``BAR_STATUS`` reads, most of which sit in
  the sync bench that stops early.
* ``rfa_sync``: barrier staging, release and the uncorrectable-row path.
* ``rfa_coh``: the set-pressure yield is never taken.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 20 50

   * - Cover point
     - Bins hit
     - Missed
   * - ``rfa.corner``
     - 4/5
     - barrier generation wrap with a late arrival
   * - ``rfa.flow``
     - 8/12
     - retry, SYNC on ``m_evt``, WAKE, RELEASE
   * - ``rfa.op_size_hit``
     - 49/54
     - FADD at both sizes on hit and miss, CAS128 on a miss
   * - ``rfa.snoop_crossing``
     - 8/8
     -
   * - ``rfa.snoop_result``
     - 3/4
     - INV_RET_DIRTY answered without data
   * - ``rfa.status``
     - 5/5
     -

Of the 44 cover properties, 24 were hit. The misses include every cover
property that is disabled by a ``startup`` wire set from ``$time == 0``.
Verilator evaluates that assign once and never again, so the wire stays high
and those properties (and the assertions beside them) never count or fire.
A direct ``disable iff ($time == 0)`` in the property does not have this
problem on 5.052. The remaining misses are in ``rfa_sync``, ``rfa_regs``,
the coherence yield and the ingress buffer, which the failing benches do not
reach.

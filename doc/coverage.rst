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

``make test`` and ``make coverage`` read one run of every bench under
``dv/tests``, made by ``dv/run_tests.py --coverage`` in ``$(BUILD)/tests``
(``TEST_BUILD``). The option adds ``--coverage-line`` and ``--coverage-user``
to the Verilator build, so the benches are simulated once for both targets.
In ``make ci`` the two targets share that run, and either target run alone
makes it first. Toggle coverage is not built. At the end of a
run each simulation writes ``coverage.dat`` to its bench folder, and every
bench that uses the top-level environment writes ``coverage_<bench>.xml``
through cocotb-coverage. The runner removes both files from a bench folder
before the bench starts, so figures never mix two runs.

A failing test does not stop the coverage report, because ``make test`` owns
test results. The verdict of ``make test`` on the same run and each bench's
pass and fail counts are printed with the figures, so a figure taken from
failing benches is never mistaken for a clean one.

``dv/coverage/report.py`` then does the rest:

* ``verilator_coverage --write`` merges the ``coverage.dat`` files.
* ``verilator_coverage --write-info`` turns the merged data into an lcov
  file, from which line coverage is taken.
* Branch coverage is counted from the merged points (see below).
* ``verilator_coverage --annotate`` writes annotated sources to
  ``$(BUILD)/tests/report/annotated`` for reading the misses.
* ``merge_coverage`` of cocotb-coverage merges the XML files, and each cover
  point of the plan is checked bin by bin.

The whole report is also written to ``$(BUILD)/tests/report/report.txt``.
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

The figures below come from ``make coverage`` inside a ``.ci/run`` of
commit ce12c64 on a clean clone. Every unit not listed reached 100% of its
lines and branches, and ``rfa_top`` and ``rfa_cache``, the parity and SECDED
modules had nothing left to measure after the exclusions.

.. list-table:: Code coverage below 100%
   :header-rows: 1
   :widths: 28 24 24

   * - Unit
     - Lines
     - Branches
   * - ``rfa_tracker_chain``
     - 164/166 (98.8%)
     - 79/80 (98.8%)
   * - ``rfa_err``
     - 88/89 (98.9%)
     - 26/27 (96.3%)
   * - ``rfa_ram_1r1w``
     - 21/22 (95.5%)
     - 10/12 (83.3%)
   * - ``rfa_coh_mb``
     - 107/107 (100.0%)
     - 42/43 (97.7%)
   * - ``rfa_link_tx``
     - 17/17 (100.0%)
     - 11/12 (91.7%)
   * - total
     - 3093/3097 (99.9%)
     - 1152/1158 (99.5%)

Every bin of the six functional cover points is hit (``rfa.corner`` 5,
``rfa.flow`` 12, ``rfa.op_size_hit`` 54, ``rfa.snoop_crossing`` 8,
``rfa.snoop_result`` 4, ``rfa.status`` 5).

In that run 85 of the 90 SystemVerilog cover properties were hit, among them
``c_withheld`` (128 times) and ``c_overfill`` (twice). The other five are
covers of the victim pick's vetoes that no legal input reaches, listed with
their reasons in ``dv/coverage/known_misses.txt``. In the run of eb8920e,
before three tests of the unit bench ``rfa_cache`` were added, 81 were hit.

The vetoes of those five covers were later proved dead in the tag-stage proof
and removed from the victim pick, and their nine covers went with them (the
four that were hit always beside a low ``ca_set_usable``, and the five
misses). The checkers then had 88 cover properties, with
``c_hold_after_issue`` restored, and ``dv/coverage/known_misses.txt`` lists
none. The ``make coverage`` of the ``.ci/run`` of 9312687 hit all 88, with
99.9% of lines (3,280 of 3,284) and 99.4% of branches (1,234 of 1,241).

The cover ``c_hold_after_issue`` of rfa_bank_claim_sva marks a bank hold
whose head issues in the hold cycle. A run of the benches ``top_targets``,
``top_fadd_bank`` and ``top_progress`` alone, with
``dv/run_tests.py --coverage``, hit it 8, 29 and 94 times, so it is not a
known miss.

The changes that bound the waits of the Response bound added eight cover
properties, so the checkers have 96:

* ``c_hold_waits_for_room`` and ``c_held_pick_after_refused_pick``
  (rfa_cache_sva), a full claim run whose hold lacks completion-queue room,
  and a held pick with room right after a pick without it
* ``c_first_wait_armed`` and ``c_first_passed`` (rfa_coh_wb_sva), a first
  acquire that waited at the head with the wait bound armed, and one passed
  by a writeback start
* ``c_end_wrap`` and ``c_hold_direct`` (rfa_tracker_sva), an end pick that
  wraps past the last ended chain while another chain waits, and a hold on
  an empty chain answered at once
* ``c_completion_beside_aged_immediate`` and
  ``c_other_send_beside_aged_immediate`` (rfa_resp_sva), a completion, and a
  timeout RETRY or replay, sent while an aged immediate response waits

The ``make coverage`` of the ``.ci/run`` of 232f016 hit all 96, with 99.9%
of lines (3,301 of 3,305) and 99.4% of branches (1,252 of 1,259).

An earlier run showed ``c_quarantine_refused`` in the rfa_err checker at
zero, after the cache's quarantine scan began to count its own open request.
Since the cache can no longer ask for a way that rfa_err must refuse, that
cover was replaced by the assertion ``a_quarantine_taken``.

# Ribbonfish-AMO

Ribbonfish-AMO is a far-atomics and synchronization unit that sits beside one
home-node slice of a 128-core processor. Requesters send atomics over a
credit-based mesh channel. The unit takes the target line Unique from the home
node into a 16 KB SECDED-protected line cache, executes the operation there
exactly once, even when the requester retransmits it, and answers with the old
value.

```
        s_req                                                          m_rsp
 mesh ──────► rfa_ingress ──► rfa_tracker ──► rfa_cache ──► rfa_alu ──► rfa_resp ──────► mesh
                 │   ▲          │     ▲         ▲   │ │                    ▲   │
                 ▼   │          │     │         │   │ │                    │   ▼
              rfa_dedupe ◄──────┼─────┼─────────┼───┼─┼─────────── capture ┘
                                ▼     │         │   │ │
                             rfa_coh ◄┴─────────┴───┘ └─────► rfa_sync ──────► m_evt
   home node ◄── m_hreq, m_snprsp ──┤
   home node ──► s_hgnt, s_snp ─────┘        rfa_err ──► irq     rfa_regs ◄──► APB4
```

This is not release 1.0. The RTL, the testbench and the checks in CI are in
place, and the whole block meets 425 MHz in synthesis, but three of the ten
units (rfa_tracker, rfa_cache and rfa_dedupe) have no layout on this RTL (see
the known issues).

## Features

All ten units are built and connected in `rfa_top`, and every feature below
runs in the top-level tests through the ports.

- ADD, AND, OR, XOR, SMIN, SMAX, UMIN, UMAX, SWAP, CAS and LOAD on 32 and
  64 bits, FADD on FP32 and FP64 (round to nearest even, subnormals kept,
  canonical NaN), and CAS128.
- 64 tracker entries with a line CAM, one chain per line and age-ordered
  issue, so same-line atomics take effect in arrival order.
- A 16 KB, 4-way cache of 64-byte lines in eight single-port banks, with
  SECDED per 64 bits, a poison bit per granule, same-granule forwarding for
  one completion per cycle on one word, and a background scrub.
- A window of 8 sequences for each of 128 requesters, merge of a copy that
  arrives while its original is in flight, bit-exact replay from a response
  pool kept in two copies, and credit recovery for dropped flits.
- 16 miss buffers with their own writeback slots, home RETRY and
  CREDIT_GRANT, four snoop slots served round-robin, the bounded snoop hold
  and miss timeouts.
- 256 hardware barriers with generations and staged member counts, 128
  address monitors with WAKE events, error counters and logs, line
  quarantine, the interrupt, and the APB4 register block (`sw/rfa_regs.h`).
- Build options `ENABLE_FP`, `ENABLE_CAS128` and `ENABLE_SYNC`, all on by
  default.

The RTL is in `rtl/`, with the file lists `rfa.f` (default build), `rfa_min.f`
(minimal build) and `rfa_sva.f` (the bound checkers in `rtl/sva/`). The
minimal build reads the same files as the default one, and it leaves out FP,
CAS128 and sync because `ENABLE_FP`, `ENABLE_CAS128` and `ENABLE_SYNC` are
set to 0 on `rfa_top`.
The interface specification is `doc/interface.rst`, and `doc/index.rst` lists
the other engineering notes.

## Build and test

CI runs `.ci/run`, which installs the Python packages (cocotb 2.1.0,
cocotb-coverage 2.0, softfloatpy) and calls `make ci`. The tools must be on
PATH: Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys
with `yosys-smtbmc` and `yices-smt2`, and eqy. Every target takes
`BUILD=<folder>` (default `build`). `JOBS` (default the number of cores) sets
how many tasks run at once. To run the benches or the `make perf-*` targets
outside `.ci/run`, install the same packages first:

```
python3 -m pip install cocotb==2.1.0 cocotb-coverage==2.0 softfloatpy
```

| target | what it runs | in `make ci` |
|---|---|---|
| `make lint` | Verilator -Wall and slang on the default and the minimal build, with and without the checkers, and on each of the ten shared leaf modules (RAM wrappers, SECDED, parity, credit counter, FIFO and link) as a top with its checker, a Verible format check of every RTL and checker file, and `dv/check_defs.py`, which compares the testbench encodings with the RTL's definitions header | yes |
| `make elab` | Yosys reads both builds and the ten shared leaf modules and fails on a latch, a combinational loop, or an undriven or multiply driven net | yes |
| `make test` | every cocotb bench under `dv/tests` on Verilator with assertions on, built with line and user coverage, `TEST_JOBS` at a time (default `JOBS`). The run is kept in `<BUILD>/tests` and shared with `make coverage`. | yes |
| `make coverage` | line, branch, cover-property and functional coverage, read from the same test run as `make test`. Either target run alone makes the run first. | yes |
| `make formal` | every SymbiYosys task of the `.sby` files under `formal/`, except the three that `formal/formal.mk` keeps out, `FORMAL_JOBS` at a time (default `JOBS`), each in its own work folder under `<BUILD>/formal`. `FORMAL_TASKS` on the command line picks some of them. | yes |
| `make mutants` | the mutant table in `dv/mutants` for the units in `dv/mutants/units_in_ci.txt`, `MUTANT_JOBS` rows at a time (default `JOBS`), each built from the unchanged model | yes |
| `make perf-hit-latency`, `make perf-contended-add`, `make perf-distinct-miss` | one test of the bench `top_targets` each, run in `<BUILD>/perf`, printing its figure against the target | no |
| `make model` | the 30 rumur runs of the two models in `dv/murphi`, about 25 minutes on one core. It needs the `rumur` package and a C compiler. | no |
| `make synth` | the OpenROAD flow on ASAP7 for `rfa_top`, or for one unit with `SYN_DESIGN=<unit>`. It needs the flow and its ASAP7 platform in `FLOW_HOME` (default `/opt/orfs/flow`), and OpenSTA (`sta`) on PATH for the timing report. | no |
| `make pnr` | layout of the ten units one after another, or of one with `SYN_DESIGN=<unit>`. The units past 40,000 cells are laid out at the reduced sizes of `syn/config.mk` (rfa_cache with 8 sets, rfa_dedupe with 32 requesters, rfa_coh with 4 miss buffers and 2 snoop slots, rfa_tracker and rfa_resp with 16 entries), with every structure of the full unit kept. The check after routing runs `openroad` from PATH. | no |
| `make netlist-check` | the reset check from X and the smoke test on the `rfa_top` netlist that `make synth` left (or on `NETLIST=<file>`), in Icarus Verilog. It needs `iverilog` on PATH and the ASAP7 cell models in `FLOW_HOME`. With `SYN_DESIGN=<unit>` it runs the reset check alone on that unit's netlist, and with `SYN_VARIANT=pnr` it takes the routed netlist that `make pnr` left. | no |
| `make boundary-check` | OpenSTA on the whole-block netlist that `make synth` left (or on `NETLIST=<file>`), at the slow corner. It fails when a signal between two units arrives later than 700 ps, or than its larger share in `syn/constraint.sdc` for the two timing exceptions of rfa_resp, and prints the worst bit of each bus. It needs `sta` on PATH and the ASAP7 platform in `FLOW_HOME` for the libraries, and takes about a minute. | no |
| `make format` | Verible formatting of the RTL and checker files in place | no |

`make ci` runs the test run, the mutants, the proofs, lint and elaboration in
one make of `JOBS` jobs, and then judges the test run for `make test` and
`make coverage`. The bench runner, the mutant runner and the proofs take
make's job tokens for their parallel tasks, so the long proofs and the
mutants overlap the benches and no more than `JOBS` tasks run at once. A test
listed in `dv/known_failures.txt` is reported but does not fail `make test`.

The bench runner builds one Verilator model for all benches of the same top
level, sources, parameters and defines. It builds every model first, the
whole-block ones first, and starts the benches of each model in the order of
their `timeout_s`, longest first. The proofs start in the order of their time
limits, longest first, and the mutant runner starts the eqy proofs beside the
run that builds the unchanged models.

The flow targets `make synth`, `make pnr`, `make netlist-check` and
`make boundary-check` work in `<BUILD>/syn/<design>`, where the flow leaves
its results, reports and logs. The flow gets `NUM_CORES` cores (default 2).

Chosen benches run through `dv/run_tests.py`, and chosen proof tasks through
`FORMAL_TASKS`, for example:

```
python3 dv/run_tests.py --bench top_smoke,fifo_4 -j 2 --build build/benches
make formal FORMAL_TASKS="fifo/fifo.sby:depth2 credit_cnt/credit_cnt.sby:init4"
```

A bench is named by the `BENCH` entry of its file in `dv/tests`, or after the
file without `test_` when the entry has no name. One file can hold several
benches (`fifo_1`, `fifo_4` and `fifo_5`). `--filter` takes part of a bench
name and `--test` a regular expression on the test names.

## Measured results

Cycle figures are from the cocotb benches on Verilator, through `.ci/run`,
whose `make test` also runs the three tests behind the `make perf-*` targets.
The test, coverage and mutant figures are from the `.ci/run` of ce12c64.

| figure | target | measured | make target |
|---|---|---|---|
| uncontended hit latency, s_req flit to m_rsp flit | at most 14 cycles | 13 cycles | `make perf-hit-latency` |
| contended 64-bit ADD to one word from 64 requesters, after warm-up | at least 0.9 per cycle | 1.000 per cycle | `make perf-contended-add` |
| ADDs to distinct missing lines, home latency 120 cycles | at least 0.12 per cycle | 0.127 per cycle | `make perf-distinct-miss` |
| 1% flit drops, 1 in 1000 flits with a bit flip, SRAM single and double flips, home poison and RETRY, eight fixed seeds of 20,480 requests from 64 requesters | no lost or duplicated update, every error corrected or contained | all eight seeds pass | `make test` (benches `top_faults_seed1` to `top_faults_seed8`) |
| tests | all pass | 322: 320 pass, and the two resend tests of `top_bound` fail and are listed as known failures (see the known issues) | `make test` |
| line coverage of the RTL units | 90% | 99.9% (3,093 of 3,097) | `make coverage` |
| branch coverage (if, else and case arms, counted by `dv/coverage/report.py`) | 90% | 99.5% (1,152 of 1,158) | `make coverage` |
| SystemVerilog cover properties | every one | 85 of 90. The other five are listed in `dv/coverage/known_misses.txt` with the reason no legal input reaches them | `make coverage` |
| functional cover points of the test plan | every bin | every bin (88 bins in six cover points) | `make coverage` |
| formal proofs: FIFO, credit counter, rfa_dedupe (2 requesters, window 4), rfa_tracker (4 entries) and the rfa_cache_tags tag stage (2 sets of 2 ways) without bound, the rfa_coh held-snoop answer by bounded runs (2 miss buffers and 2 snoop slots to depth 50, 1 miss buffer and 4 snoop slots to depth 70), one cover task | every task passes | 13 of 13 tasks pass | `make formal` |
| mutants, 42 rows (22 control, 20 data) in all ten units | every row killed or proved, at most two waived | 38 killed, 2 proved equivalent by eqy (rows 25 and 44), 2 waived (rows 8 and 14), none survived | `make mutants` |
| rumur models | pass | 30 runs: 6 pass, and each of the 24 counterexamples is found again with its fix off | `make model` |
| CI time | about 30 minutes, within 120 on two cores | 1,460 s (24 minutes) for `.ci/run` of ce12c64 on eight cores beside one layout, and 4,182 s (70 minutes) for eb8920e pinned to two cores (`taskset -c 0,1`) beside layouts on the other cores | `make ci` |

Synthesis and layout are on ASAP7 at 2.35 ns (425 MHz). Synthesis figures are
timed before placement, on data pins only, with ABC given the period as its
delay target.

| design | cells | area | worst setup slack, slow corner | worst hold slack, fast corner | make target |
|---|---|---|---|---|---|
| rfa_top (453120f, the RTL of this revision) | 676,361 and 47 RAM macros | 96,046 um2 | +5.0 ps | -1.4 ps, before hold repair | `make synth` |
| rfa_top (48d8f22, keep flag after the victim pick) | 677,293 and 47 RAM macros | 96,268 um2 | -119.0 ps | -1.4 ps | `make synth` |
| rfa_top before the redesign (af0a807) | 617,302 and 47 RAM macros | 90,611 um2 | -1,046.7 ps | -1.4 ps | `make synth` |

On the netlist of 453120f, `make boundary-check` passes: every signal
between two units arrives by 700 ps at the slow corner, the latest being
`rs_cap_value` at 687.0 ps of its 750 ps share, and `make netlist-check`
passes the reset check from X and the smoke test, which sees a hit answered
in 13 cycles and a miss in 146.

The whole block is past 40,000 cells, so `make pnr` lays it out unit by unit,
the five largest at reduced sizes. A layout passes with every net routed, no
router DRC violation and no negative slack at either corner after routing.
The layouts below were made on a copy of 453120f.

| design | size | cells | area | worst setup slack, slow and fast corner | worst hold slack, slow and fast corner | make target |
|---|---|---|---|---|---|---|
| rfa_ingress | full | 20,291 | 2,943 um2 | +50.9 ps, +147.7 ps | +46.8 ps, +36.0 ps | `make pnr SYN_DESIGN=rfa_ingress` |
| rfa_regs | full | 1,378 | 160 um2 | +220.2 ps, +404.8 ps | +54.1 ps, +37.2 ps | `make pnr SYN_DESIGN=rfa_regs` |
| rfa_err | full | 3,192 | 443 um2 | +319.4 ps, +399.0 ps | +78.2 ps, +37.3 ps | `make pnr SYN_DESIGN=rfa_err` |
| rfa_alu | full | 11,424 | 1,496 um2 | +298.5 ps, +390.6 ps | +72.2 ps, +37.2 ps | `make pnr SYN_DESIGN=rfa_alu` |
| rfa_sync | full | 14,600 | 2,892 um2 | +71.8 ps, +316.0 ps | +60.9 ps, +15.1 ps | `make pnr SYN_DESIGN=rfa_sync` |
| rfa_coh | 4 miss buffers, 2 snoop slots | 42,890 | 6,422 um2 | +284.9 ps, +385.8 ps | +60.2 ps, +33.5 ps | `make pnr SYN_DESIGN=rfa_coh` |
| rfa_resp | 16 entries | 25,177 | 3,358 um2 | +40.8 ps, +294.3 ps | +64.3 ps, +35.7 ps | `make pnr SYN_DESIGN=rfa_resp` |

`make netlist-check SYN_DESIGN=<unit> SYN_VARIANT=pnr` passes the reset
check on the routed netlist of each of these seven units.

## What was run for this release

- `.ci/run` on a clean clone with an empty HOME, of commit eb8920e, pinned
  to two cores (`taskset -c 0,1`) beside the layouts: `make lint`,
  `make elab`, `make test`, `make coverage`, `make formal` and
  `make mutants` pass in 4,182 s.
- `.ci/run` of ce12c64 in the same way on eight cores, beside one layout:
  `make lint`, `make elab`, `make test`, `make coverage`, `make formal` and
  `make mutants` pass, with the figures above, in 1,460 s. ce12c64 differs
  from eb8920e in three tests of the unit bench `rfa_cache`, two assertions
  of the tag-stage proof, the list of known cover misses and documents. The
  commits after it change documents, except one that moves two bench
  set-ups into `dv/tb/scenarios.py` with the same stimulus. `top_tagstage`,
  `top_victim`, `top_bound` and `top_reach` were run on that one (20 pass,
  and the two known failures fail), not a full `.ci/run`.
- `make model`: all 30 runs as expected, in 3,868 s beside the layouts
  with `MODEL_TIME_LIMIT=1800`. The model files are unchanged since.
- `make synth` of the whole block on 453120f, and `make boundary-check` and
  `make netlist-check` on its netlist. The RTL has not changed since.
- `make pnr` of all ten units on 453120f, of which seven finished and
  passed, and `make netlist-check` on each of their routed netlists.
- Fault seeds 9 to 40 of `top_faults_seedN`, outside CI (`RFA_FAULT_SEEDS`,
  verification plan, Fault injection): all 32 pass.
- Not run for this release: a finished layout of rfa_tracker, rfa_cache
  and rfa_dedupe (see the known issues), unit synthesis of rfa_tracker,
  rfa_coh and rfa_cache at full size on the redesign.
- No release tag was made, because rfa_tracker, rfa_cache and rfa_dedupe
  have not passed `make pnr`.

## Known issues

Each line is a miss, a weakness or a check not yet run, with its reason.

- The whole block meets 425 MHz before placement by +5.0 ps (`make synth`
  of 453120f). The worst paths start at the tag stage's update records and
  end at the yield keep flag (+5.0 ps), the lookup hit (+28.8 ps) and the
  lookup state (+52.1 ps), and rfa_dedupe's I1 path to the pool's free count
  has +49.4 ps. The whole block is not laid out, and the units are laid out
  alone with budgets at their ports and the large ones at reduced sizes, so
  the slack of these paths after routing at full size is not known.
- Three units have no layout on this RTL: rfa_tracker at 16 entries,
  rfa_cache at 8 sets and rfa_dedupe at 32 requesters. The machine's 23 GB
  of memory stopped them. rfa_tracker was ended in its first
  detailed-routing iteration at 8.2 GB. rfa_cache was ended in detailed
  placement and, resumed, stopped by hand in clock tree synthesis to keep
  memory for other layouts. rfa_dedupe was ended in detailed placement and,
  resumed, was still in clock tree synthesis when this revision was made,
  with -244.3 ps of setup slack at the slow corner on the path into its
  pool's free count. No figure after routing exists for the three
  (implementation note, Layout). An earlier attempt at all ten units ended
  with no results, so this is the second.
- The rule that each unit alone meets its budgets is shown after routing
  for the seven units laid out, rfa_resp and rfa_coh at reduced sizes. It is
  not shown for rfa_tracker and rfa_cache, which were not synthesized alone
  on the redesign, and rfa_dedupe misses it in its layout so far (above).
- Two ports of rfa_resp keep shares above 700 ps as timing exceptions
  (`rs_cap_*` at 750 ps and `rs_rpl_ready` at 1,000 ps, implementation
  note, Unit budgets). `make boundary-check` measures them on the
  whole-block netlist at 687.0 ps (`rs_cap_value`) and 667.4 ps, so
  `rs_cap_value` is only 13 ps inside 700 ps. They were not measured with
  the units laid out.
- The response bound of the specification is derived, not proved. The
  worst-case bench `top_bound` reaches 2,108 of 6,030 cycles without RETRY
  and 4,946 of 12,942 with it, and 9,536 of 23,694 in a set with quarantined
  ways, or 22,528 of 51,342 there with home RETRY. The limit of 68
  ways that `a_way_wait_bounded` allows to pass a waiting chain is reasoned,
  not proved.
- The unit misses the specification's resend term R = 16 cycles from
  CREDIT_GRANT to the credited ACQUIRE_UNIQUE. With a home that answers in
  1 to 3 cycles and every first acquire retried, the two resend tests of
  `top_bound` see 28 and 42 cycles. Lower miss buffers and direct
  writebacks go first on `m_hreq`, and a CREDIT_GRANT can wait in the grant
  queue behind a GRANT whose victim is not yet read out. Both tests are
  listed in `dv/known_failures.txt`. Every request of both tests met the
  response bound, but its derivation counts R in each acquire with RETRY.
- Three cases that the derivation of the bound may not count (set pressure
  in several sets, a re-acquire after a snoop that passes an older waiting
  head, an integer head behind an FADD stream under the bank hold) are
  driven by `top_progress`. No run came near the bound, and the ports do not
  show that an integer head waited behind the bank hold.
- The held-snoop bound is checked by bounded runs only (2 miss buffers and 2
  snoop slots to depth 50, 1 miss buffer and 4 snoop slots to depth 70).
  The longest tasks took up to 343 s (`coh_bmc4`) and 563 s
  (`dedupe_prove`) in the CI runs of this revision beside layouts, against
  a 900 s limit per task.
- The bench `top_hazards` reaches the cases of design review TP1, TP2 and
  TP6 at the ports, but some parts of their fixes are shown only by unit
  tests. With only the LOST of I3 removed (TP1), the three top-level tests
  of TP1 pass and no checker fires. The TP2 test reaches the RETRY stream
  to the last usable way, but on a copy with the I2 record veto restored it
  holds back no pick, and it was not run without the rule that only an
  admitted request holds a chain. A copy without the HELD report of a PEND
  way under a snoop wait (TP6) passes the TP6 test in all 30 trials.
- The bench `top_victim` reaches RT11 in the cycle of the quarantine request
  and in the next, the snoop-take veto, the `ca_set_usable` veto, the TP5
  recheck at the scrub take and the RT7 drop of a stale chain end. A copy of
  the RTL without each of the first three guards trips an assertion in it.
  Without the TP5 recheck the scrub-pin record veto refuses the pick and
  nothing fires, and without the RT7 drop nothing fires either, so no
  top-level run shows that those two guards are needed. The `er_quarantine`,
  scrub-pin, read-out accept and yield take vetoes are reached by no
  top-level test. The unit bench `rfa_cache` reaches the `er_quarantine`,
  read-out accept and yield take vetoes, and only the yield take record veto
  alone. Without that veto `a_victim_not_held` fires, and without each of
  the others the tests pass because `ca_set_usable` refuses the same picks.
  No test reaches the two scrub vetoes, because a scrub take is dropped on a
  set that a miss names, nor `c_veto_quarantined_alone` and
  `c_veto_rdo_record_alone`. These five covers are listed in
  `dv/coverage/known_misses.txt` with their reasons.
- The TP4 dirty-flag guard was run with the fix removed. `rfa_cache`,
  `top_snoop`, `top_basic` and `top_faults_seed2` pass and nothing fires,
  so no run shows that the guard is needed.
- The Murphi pipeline model leaves out yields, scrub, quarantine, the write
  record, the dirty bit, pool and replay. Its victim pick therefore has no
  quarantine, scrub, yield or read-out-accept veto, and the veto on a low
  `ca_set_usable` has no counterexample, because the acknowledge gap and the
  take veto refuse the same picks first. The model also takes a read-out in
  the cycle it is chosen, ends a chain that a miss timeout empties where the
  RTL keeps it for its fill (TP6), checks the line compare of `co_mb_ok`
  only in its run with two miss buffers, and has three lines in a set only
  with three requests and no miss timeout.
- A scrub visit that has been owed for two cycles reserves two slots on
  every bank, so an integer stream gives up to four picks to each visit. In
  `top_scrub::test_scrub_idle_lines_dense_stream` (`make test`), at
  SCRUB_INTERVAL 8 and 64-bit ADDs on all eight banks, the stream completes
  0.548 ADDs per cycle while the scrub corrects all 240 flipped lines in
  2,067 cycles against a bound of 2,112. The same stream ran at 0.986 per
  cycle on the RTL before the reservation, where it let one of the 240
  scrubs through in 8,694 cycles. At the reset value of SCRUB_INTERVAL
  (1,024) the cost is at most four picks per 1,024 cycles, and the
  performance targets are measured with the scrub off.
- The five tests of `top_tagstage` also pass on the RTL before the earlier
  tag-stage change, and the ports do not show the snoop match, so no run
  shows that the tests of design review TR1 reach the case.
- An `s_req` SYNC with two flips in one parity slice that make it read as a
  request, while fewer than 8 credits are owed, is executed as a request of
  requester 0 with the SYNC count as its sequence. Parity cannot see it, and
  the unit only keeps the credits right (interface specification, "Corrupted
  SYNC on s_req").
- A copy that arrives while its request is in the unit may be merged or
  replayed, so the requester models accept one extra answer to such a
  request. Only `top_monitor` counts WAKEs against the model.
- The hold count is checked exactly only by the white-box bench `top_hold`,
  because every count up to four gives a legal order at the ports.
- Three or more SRAM flips piling up in one row between rewrites are beyond
  SECDED and can be miscorrected silently. The fault tests keep at most one
  flip pending per row.
- Barrier arrivals are sustained at about one every two cycles, because the
  barrier table has one port.
- The two-core CI time was measured only beside layouts on the other
  cores: 4,182 s for eb8920e, inside the 120-minute limit. An idle two-core
  machine was not timed.
- `rtl/rfa_top.v` (1,094 lines), `rtl/rfa_cache.v` (752), `rtl/rfa_dedupe.v`
  (683) and `rtl/rfa_cache_tags.v` (622) are past 600 lines of text. Counted
  without blank lines, comments, port declarations, module parameters and
  named connections (a `localparam` counts), every RTL file is under 600
  lines of logic. The largest is `rtl/rfa_dedupe.v` with 459, and
  `rtl/rfa_top.v` (358) and `rtl/rfa_cache.v` (173) are mostly instances.
- Some header parameters of the cache and tracker units still repeat
  defaults (way-state, snoop-kind, read-kind and pseudo-kind widths, the
  event and hold channel counts) instead of taking shared macros.
- No mutant row falls on the victim pick's registered vetoes. The rows are
  drawn at random, and the three drawn from the tag stage (43 to 45) land
  elsewhere in it. The vetoes are checked by the guard-removal runs of the
  design review instead.
- `make model` ran beside the layouts with `MODEL_TIME_LIMIT=1800`, because
  its longest run (`msg`) took 945 s there, past the default limit of 300 s.
  An idle machine was not timed.

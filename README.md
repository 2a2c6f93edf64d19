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
                 │   ▲          │     ▲        tags, data      │           ▲   │
                 ▼   │          │     │        pipeline        │           │   ▼
              rfa_dedupe ◄──────┼─────┼────────────────────────┼── capture ┘
                                ▼     │                        ▼
                             rfa_coh ◄┘                     rfa_sync ──────► m_evt
   home node ◄── m_hreq, m_snprsp ──┤
   home node ──► s_hgnt, s_snp ─────┘        rfa_err ──► irq     rfa_regs ◄──► APB4
```

This is not release 1.0. The RTL, the testbench and the checks in CI are in
place, but the whole block has not been shown to meet 425 MHz and not every
unit has been laid out (see the known issues).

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
(no FP, CAS128 or sync) and `rfa_sva.f` (the bound checkers in `rtl/sva/`).
The interface specification is `doc/interface.rst`, and `doc/index.rst` lists
the other engineering notes.

## Build and test

CI runs `.ci/run`, which installs the Python packages (cocotb 2.1.0,
cocotb-coverage 2.0, softfloatpy) and calls `make ci`. The tools must be on
PATH: Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys
with `yosys-smtbmc` and `yices-smt2`, and eqy. Every target takes
`BUILD=<folder>` (default `build`), and `make test` runs `JOBS` benches at
once (default the number of cores).

| target | what it runs | in `make ci` |
|---|---|---|
| `make lint` | Verilator -Wall and slang on the default and the minimal build, with and without the checkers, and on each leaf module, a Verible format check of every RTL and checker file, and `dv/check_defs.py`, which compares the testbench encodings with the RTL's definitions header | yes |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, or an undriven or multiply driven net | yes |
| `make test` | every cocotb bench under `dv/tests` on Verilator with assertions on, built with line and user coverage. The run is kept in `build/tests` and shared with `make coverage`. | yes |
| `make coverage` | line, branch, cover-property and functional coverage, read from the same test run as `make test`. Either target run alone makes the run first. | yes |
| `make formal` | the SymbiYosys proofs in `formal/` | yes |
| `make mutants` | the mutant table in `dv/mutants` for the units in `dv/mutants/units_in_ci.txt`, `MUTANT_JOBS` rows at a time (default the number of cores), each built from the unchanged model | yes |
| `make perf-hit-latency`, `make perf-contended-add`, `make perf-distinct-miss` | one test of the bench `top_targets` each, printing its figure against the target | no |
| `make model` | the 28 rumur runs of the two models in `dv/murphi`, about twenty minutes on one core. It needs the `rumur` package and a C compiler. | no |
| `make synth` | the OpenROAD flow on ASAP7 for `rfa_top`, or for one unit with `SYN_DESIGN=<unit>`. It needs the flow and its ASAP7 platform in `FLOW_HOME` (default `/opt/orfs/flow`). | no |
| `make pnr` | layout of the ten units one after another, or of one with `SYN_DESIGN=<unit>`. The units past 40,000 cells are laid out at the reduced sizes of `syn/config.mk` (rfa_dedupe with 32 requesters, rfa_coh with 4 miss buffers and 2 snoop slots, rfa_tracker and rfa_resp with 16 entries), with every structure of the full unit kept. | no |
| `make netlist-check` | the reset check from X and the smoke test on the `rfa_top` netlist that `make synth` left (or on `NETLIST=<file>`), in Icarus Verilog. With `SYN_DESIGN=<unit>` it runs the reset check alone on that unit's netlist. | no |
| `make format` | Verible formatting of the RTL in place | no |

`make ci` runs three rounds, each with `JOBS` processes: lint, elaboration
and the proofs, then one test run that `make test` and `make coverage` both
judge, then the mutants. A test listed in `dv/known_failures.txt` is reported
but does not fail `make test`.

## Measured results

Cycle figures are from the cocotb benches on Verilator. `make test` also runs
the three performance tests of the bench `top_targets`. The figures below
were measured on the revision that lands (`make ci` through `.ci/run`, and
the three `make perf-*` targets), except where a row says otherwise.

| figure | target | measured | make target |
|---|---|---|---|
| uncontended hit latency, s_req flit to m_rsp flit | at most 14 cycles | 12 cycles | `make perf-hit-latency` |
| contended 64-bit ADD to one word from 64 requesters, after warm-up | at least 0.9 per cycle | 1.000 per cycle | `make perf-contended-add` |
| ADDs to distinct missing lines, home latency 120 cycles | at least 0.12 per cycle | 0.126 per cycle | `make perf-distinct-miss` |
| 1% flit drops, 1 in 1000 flits with a bit flip, SRAM single and double flips, home poison and RETRY, eight fixed seeds of 20,480 requests from 64 requesters | no lost or duplicated update, every error corrected or contained | all eight seeds pass | `make test` (benches `top_faults_seed1` to `top_faults_seed8`) |
| tests | all pass | 216 of 216 pass, and none is listed as a known failure | `make test` |
| line coverage of the RTL units | 90% | 99.8% (2,934 of 2,941) | `make coverage` |
| branch coverage (if, else and case arms, counted by `dv/coverage/report.py`) | 90% | 99.4% (1,117 of 1,124) | `make coverage` |
| SystemVerilog cover properties | every one | 53 of 53 | `make coverage` |
| functional cover points of the test plan | every bin | every bin (88 bins in six cover points) | `make coverage` |
| formal proofs: FIFO, credit counter, rfa_dedupe (2 requesters, window 4), rfa_tracker (4 entries) and the rfa_cache_tags tag stage (2 sets of 2 ways) without bound, the rfa_coh held-snoop answer by bounded runs (2 miss buffers and 2 snoop slots to depth 50, 1 miss buffer and 4 snoop slots to depth 70), one cover task | every task passes | 13 of 13 tasks pass (coh_bmc4 in 192 s, tracker_prove 115 s, coh_bmc 64 s, the rest under 10 s) | `make formal` |
| mutants, 36 rows (18 control, 18 data) in all ten units | every row killed or proved, at most two waived | 33 killed, 1 proved equivalent with eqy, 2 waived | `make mutants` |
| rumur models | pass | 28 runs: 5 pass, and each of the 23 counterexamples is found again with its fix off | `make model` |
| CI time on the 8-core machine | about 30 minutes | 975 s (16 minutes) for `.ci/run` of f7307a6 on a clean clone with an empty HOME and no other heavy job on the machine, and 1,225 s for cae9bdf with a whole-block synthesis and a unit layout beside it | `make ci` |
| CI time limited to two cores (`taskset -c 0,1`) | well under 90 minutes | 2,714 s (45 minutes) for `.ci/run` of cae9bdf on a clean clone with an empty HOME, 5,361 s of CPU, passing; the two cores were shared with a unit layout for most of the run | `make ci` |

Synthesis and layout are on ASAP7 at 2.35 ns (425 MHz). Synthesis figures are
timed before placement, on data pins only. A unit run alone gets the shares
of `syn/constraint.sdc` on the ports between units and the 700 ps link delays
on the block's own ports.

| design | cells | area | worst setup slack, slow corner | worst hold slack, fast corner | make target |
|---|---|---|---|---|---|
| rfa_top (dba5ef7, one RTL line before the landed revision) | 617,674 and 47 RAM macros | 90,649 um2 | -1,019.9 ps | -1.4 ps | `make synth` |

The whole block is past 40,000 cells, so `make pnr` lays it out unit by unit.
A layout passes with every net routed, no router DRC violation and no
negative slack at either corner.

| design | cells | area | worst setup slack, slow and fast corner | worst hold slack, slow and fast corner | make target |
|---|---|---|---|---|---|
| rfa_regs (full size) | 1,378 | 160 um2 | +220.2 ps, +404.8 ps | +54.1 ps, +37.2 ps | `make pnr SYN_DESIGN=rfa_regs` |
| rfa_alu (full size) | 11,818 | 1,517 um2 | +226.2 ps, +395.6 ps | +79.4 ps, +29.8 ps | `make pnr SYN_DESIGN=rfa_alu` |

`make netlist-check` on the synthesized `rfa_top` netlist runs the reset check
from X and a smoke test (ADD to a missing line, ADD as a hit, CAS pass and
fail, LOAD) in Icarus Verilog. On the netlist of the whole-block run above
both pass: every control output is known in reset and for 306 cycles after
it, and the smoke test sees the hit answered in 12 cycles.

## What was run for this release

- `.ci/run` on a clean clone with an empty HOME, of commit cae9bdf: `make
  lint`, `make elab`, `make test` (216 of 216), `make coverage`, `make
  formal` (13 tasks) and `make mutants` (all ten units) pass, in 1,225 s on
  eight cores. The commits after it change documents, the Murphi model and
  the reduced layout size of rfa_cache in `syn/config.mk`, none of which CI
  reads, and `.ci/run` of f7307a6 passed again in 975 s. Later commits
  change documents only.
- `make perf-hit-latency`, `make perf-contended-add` and `make
  perf-distinct-miss` on cae9bdf: 12 cycles, 1.000 and 0.126 per cycle.
- `make model` on the committed model files: all 28 runs as expected (5
  pass, and each of the 23 counterexamples is found with its fix off), with
  the pipeline model in the registered pipeline of the timing changes.
- `make synth` of the whole block: once on the revision before the timing
  changes (-1,013.2 ps) and once on the merged timing changes (-1,019.9 ps,
  the figure above), which differ from the landed RTL only in the s_hgnt
  receiver's credit balance. `doc/implementation.rst` gives both runs unit by
  unit.
- `make pnr`: rfa_regs and rfa_alu pass with the unit budgets.
- `make netlist-check` on the whole-block netlist: the reset check and the
  smoke test pass.
- Not run for this release: unit synthesis of rfa_tracker and rfa_cache,
  and `make pnr` of the other eight units.

## Known issues

Each line is a miss, a weakness or a check not yet run, with its reason.

- The whole block misses 425 MHz. `make synth` gives -1,019.9 ps of setup
  slack at the slow corner (about 3.37 ns, 297 MHz, before placement), against
  -1,013.2 ps before this round's timing changes. The changes took the
  tracker's miss pick and the victim pick off the worst path, but not its
  first half: the cache's fill-done register decides, through the in-flight
  checks of the issue logic, which read-out, fill or scrub is accepted in the
  cycle, and that acceptance updates the tag stage in the same cycle. From
  there the path runs through the snoop match and lookup into the registered
  victim candidates (-993.6 ps), the tracker's chain end (-1,019.9 ps) and the
  read-out requests of rfa_coh (-255.2 ps). The new s_req SYNC bound adds a
  path in rfa_ingress (-151.1 ps). The worst hold slack (-1.4 ps) is measured
  before placement, where the flow has not yet added hold buffers.
- The flow reads ABC's delay target from the constraint file by a pattern
  that `syn/constraint.sdc` does not match, so every synthesis so far mapped
  without a delay target. Giving ABC the 2,350 ps period is the first thing
  to try on the timing, and it will change every synthesis figure.
- No unit synthesis of rfa_tracker or rfa_cache was run on this revision, so
  the unit budgets of `syn/constraint.sdc` have not been tried on them.
- The victim pick is now a registered candidate per set (design review TR2).
  `tr_miss_line` still reaches `ca_miss_way` through the compare with the
  line's own REACQ way, and `ca_vic_line` through a tag mux on the set and
  the registered way.
- Layout has passed for rfa_regs and rfa_alu on this revision only. A
  layout took 30 to 70 minutes on the shared machine, and the other eight
  units were not finished. rfa_dedupe at 32 requesters was still in
  detailed routing when this revision was made, with -35.2 ps of setup slack
  at the slow corner after global routing (`dq_commit_new` through the pool
  free search to `dd_pool_idx`, about 530 ps after the port against the 500
  ps its budget leaves). `syn/config.mk` now passes `NUM_SET` 8 for
  rfa_cache, which has not been laid out. The minimum port delays are now
  measured from a register on the clock tree, which removed the hold
  violations that clock tree synthesis found on rfa_regs, but rfa_coh, whose
  layout failed on them, has not been laid out again.
- The response bound of the specification is derived, not proved. The
  worst-case bench `top_bound` reaches 2,075 of 6,030 cycles without RETRY
  and 4,932 of 9,230 with it. The limit of 68 ways that
  `a_way_wait_bounded` allows to pass a waiting chain is reasoned, not
  proved.
- Three cases that the derivation of the bound may not count (set pressure
  in several sets, a re-acquire after a snoop that passes an older waiting
  head, an integer head behind an FADD stream under the bank hold) are
  driven by `top_progress`. No run came near the bound, and the ports do not
  show that an integer head waited behind the bank hold, so the tests do not
  show that the bound holds for these cases.
- The held-snoop bound is checked by bounded runs only: 29 cycles with 2
  miss buffers and 2 snoop slots to depth 50, and 54 cycles with 1 miss
  buffer and 4 snoop slots to depth 70 (up to about 7 minutes on a loaded
  machine, under a 900 s limit). Both count only the cycles rfa_coh itself
  spends.
- The five tests of `top_tagstage` also pass on the RTL before the tag-stage
  change, and the ports do not show the snoop match, so no run shows that
  the tests of design review TR1 reach the case.
- The Murphi pipeline model of the registered pipeline leaves out yields,
  scrub, quarantine and the dirty bit, takes a read-out in the cycle it is
  chosen, and checks the line compare of `co_mb_ok` only in its run with two
  miss buffers. The top-level tests of its new case files are not written
  yet.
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
- `rtl/rfa_cache.v` (754 lines) is past the 600-line guide. Some header
  parameters of the cache and tracker units still repeat defaults
  (way-state, snoop-kind, read-kind and pseudo-kind widths, the event and
  hold channel counts) instead of taking shared macros.

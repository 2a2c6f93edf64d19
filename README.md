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
| `make model` | the 18 rumur runs of the two models in `dv/murphi`, about eight minutes on one core. It needs the `rumur` package and a C compiler. | no |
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
the three performance tests of the bench `top_targets`. Figures written as
`@@FIGURE name@@` are not yet filled in from the run of this revision.

| figure | target | measured | make target |
|---|---|---|---|
| uncontended hit latency, s_req flit to m_rsp flit | at most 14 cycles | 12 cycles | `make perf-hit-latency` |
| contended 64-bit ADD to one word from 64 requesters, after warm-up | at least 0.9 per cycle | 1.000 per cycle | `make perf-contended-add` |
| ADDs to distinct missing lines, home latency 120 cycles | at least 0.12 per cycle | 0.126 per cycle | `make perf-distinct-miss` |
| 1% flit drops, 1 in 1000 flits with a bit flip, SRAM single and double flips, home poison and RETRY, eight fixed seeds of 20,480 requests from 64 requesters | no lost or duplicated update, every error corrected or contained | @@FIGURE fault_seeds@@ | `make test` (benches `top_faults_seed1` to `top_faults_seed8`) |
| tests | all pass | @@FIGURE tests_passed@@ | `make test` |
| line coverage of the RTL units | 90% | @@FIGURE line_coverage@@ | `make coverage` |
| branch coverage (if, else and case arms, counted by `dv/coverage/report.py`) | 90% | @@FIGURE branch_coverage@@ | `make coverage` |
| SystemVerilog cover properties | every one | @@FIGURE cover_properties@@ | `make coverage` |
| functional cover points of the test plan | every bin | @@FIGURE functional_bins@@ | `make coverage` |
| formal proofs: FIFO, credit counter, rfa_dedupe (2 requesters, window 4), rfa_tracker (4 entries) and the rfa_cache_tags tag stage (2 sets of 2 ways) without bound, the rfa_coh held-snoop answer by bounded runs (2 miss buffers and 2 snoop slots to depth 50, 1 miss buffer and 4 snoop slots to depth 70), one cover task | every task passes | @@FIGURE formal_tasks@@ | `make formal` |
| mutants, 36 rows (18 control, 18 data) in all ten units | every row killed or proved, at most two waived | @@FIGURE mutants_result@@ | `make mutants` |
| rumur models | pass | 18 runs: 6 pass, and each of the 12 counterexamples is found again with its fix off | `make model` |
| CI time on the 8-core machine | about 30 minutes | @@FIGURE ci_time@@ | `make ci` |

Synthesis and layout are on ASAP7 at 2.35 ns (425 MHz). Synthesis figures are
timed before placement, on data pins only. A unit run alone gets the shares
of `syn/constraint.sdc` on the ports between units and the 700 ps link delays
on the block's own ports.

| design | cells | area | worst setup slack, slow corner | worst hold slack, fast corner | make target |
|---|---|---|---|---|---|
| rfa_top | @@FIGURE rfa_top_cells@@ | @@FIGURE rfa_top_area@@ | @@FIGURE rfa_top_setup@@ | @@FIGURE rfa_top_hold@@ | `make synth` |

The whole block is past 40,000 cells, so `make pnr` lays it out unit by unit.
A layout passes with every net routed, no router DRC violation and no
negative slack at either corner.

| design | cells | area | worst setup slack, slow and fast corner | worst hold slack, slow and fast corner | make target |
|---|---|---|---|---|---|
| @@FIGURE pnr_unit@@ | @@FIGURE pnr_cells@@ | @@FIGURE pnr_area@@ | @@FIGURE pnr_setup@@ | @@FIGURE pnr_hold@@ | `make pnr SYN_DESIGN=<unit>` |

`make netlist-check` on the synthesized `rfa_top` netlist runs the reset check
from X and a smoke test (ADD to a missing line, ADD as a hit, CAS pass and
fail, LOAD) in Icarus Verilog. Its result on this revision is
@@FIGURE netlist_check@@.

## What was run for this release

- `.ci/run` on a clean clone: @@FIGURE ci_run@@.
- `make model`, on the models as they stand: all 18 runs as expected. The
  pipeline model has not been run in the tag stage's new decision order.
- `make synth` of the whole block: @@FIGURE synth_run@@.
- `make pnr`: @@FIGURE pnr_run@@.
- `make netlist-check`: @@FIGURE netlist_run@@.
- Not run for this release: `make synth SYN_DESIGN=rfa_cache` on the new tag
  stage, and `make pnr` of rfa_cache, which `syn/config.mk` gives no reduced
  size yet.

## Known issues

Each line is a miss, a weakness or a check not yet run, with its reason.

- The whole block has not been shown to meet 425 MHz. `make synth` gives
  @@FIGURE rfa_top_setup@@ of setup slack at the slow corner. On the revision
  before the split tag stage, every worst path ran from the cache's fill-done
  register through the tag stage's victim pick and `ca_miss_ack` into the
  tracker's miss pick. The worst hold slack (@@FIGURE rfa_top_hold@@) is
  measured before placement, where the flow has not yet added hold buffers.
- No unit synthesis of rfa_tracker has been reported for the shipped RTL,
  with the bank hold and the two-cycle pick. The last unit run, made before
  the bank hold, met 2.35 ns before placement by a small margin.
- The victim pick is now a registered candidate per set (design review TR2),
  but no `make synth SYN_DESIGN=rfa_cache` has been run on the new tag stage.
  `tr_miss_line` still reaches `ca_miss_way` through the compare with the
  line's own REACQ way, and `ca_vic_line` through a tag mux on the set and
  the registered way.
- Layout has passed for @@FIGURE pnr_passed_units@@ only. rfa_cache would
  be laid out with `NUM_SET` at 8, which `syn/config.mk` does not pass yet.
- `make ci` took @@FIGURE ci_time@@ against the half-hour aim.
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
- The Murphi pipeline model runs the tag-stage decisions in the orders
  snoop, victim, lookup and lookup, snoop, victim. The RTL now takes the
  snoop match, then the lookup, then the victim pick, and no model run has
  that order.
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
- When the pool is completely empty, admission resumes one cycle after
  entries are freed, so a request in that cycle gets RETRY.
- `rtl/rfa_cache.v` (754 lines) is past the 600-line guide. Some header
  parameters of the cache and tracker units still repeat defaults
  (way-state, snoop-kind, read-kind and pseudo-kind widths, the event and
  hold channel counts) instead of taking shared macros.

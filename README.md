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

This is not release 1.0. The RTL, the testbench and the sign-off checks in CI
are complete and no known hang or data corruption remains in the tests, but
the whole block misses 425 MHz after synthesis and has not been laid out
(see the known issues).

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
| `make lint` | Verilator -Wall and slang on the default and the minimal build, with and without the checkers, and on each leaf module, and a Verible format check of every RTL and checker file | yes |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, or an undriven or multiply driven net | yes |
| `make test` | every cocotb bench under `dv/tests` on Verilator with assertions on | yes |
| `make coverage` | line, branch, cover-property and functional coverage | yes |
| `make formal` | the SymbiYosys proofs in `formal/` | yes |
| `make mutants` | the mutant table in `dv/mutants` for the units in `dv/mutants/units_in_ci.txt` | yes |
| `make perf-hit-latency`, `make perf-contended-add`, `make perf-distinct-miss` | one test of the bench `top_targets` each, printing its figure against the target | no |
| `make model` | the 18 rumur runs of the two models in `dv/murphi`, about eight minutes on one core. It needs the `rumur` package and a C compiler. | no |
| `make synth` | the OpenROAD flow on ASAP7 for `rfa_top`, or for one unit with `SYN_DESIGN=<unit>`. It needs the flow and its ASAP7 platform in `FLOW_HOME` (default `/opt/orfs/flow`). | no |
| `make pnr` | layout of the ten units one after another, or of one with `SYN_DESIGN=<unit>` | no |
| `make netlist-check` | the reset check from X and the smoke test on the `rfa_top` netlist that `make synth` left (or on `NETLIST=<file>`), in Icarus Verilog. With `SYN_DESIGN=<unit>` it runs the reset check alone on that unit's netlist. | no |
| `make format` | Verible formatting of the RTL in place | no |

`make lint`, `make elab` and `make test` run side by side in `make ci`, and
then coverage, formal and mutants do. A test listed in `dv/known_failures.txt`
is reported but does not fail `make test`.

## Measured results

Cycle figures are from the cocotb benches on Verilator. `make test` also runs
the three performance tests of the bench `top_targets`.

| figure | target | measured | make target |
|---|---|---|---|
| uncontended hit latency, s_req flit to m_rsp flit | at most 14 cycles | 12 cycles | `make perf-hit-latency` |
| contended 64-bit ADD to one word from 64 requesters, after warm-up | at least 0.9 per cycle | 1.000 per cycle | `make perf-contended-add` |
| ADDs to distinct missing lines, home latency 120 cycles | at least 0.12 per cycle | 0.126 per cycle | `make perf-distinct-miss` |
| 1% flit drops, 1 in 1000 flits with a bit flip, SRAM single and double flips, home poison and RETRY, eight fixed seeds of 20,480 requests from 64 requesters | no lost or duplicated update, every error corrected or contained | all eight seeds pass | `make test` (benches `top_faults_seed1` to `top_faults_seed8`) |
| tests | all pass | 194 of 194 pass, and none is listed as a known failure | `make test` |
| line coverage of the RTL units | 90% | 99.7% | `make coverage` |
| branch coverage (if, else and case arms, counted by `dv/coverage/report.py`) | 90% | 99.3% | `make coverage` |
| SystemVerilog cover properties | every one | 51 of 52, the one miss (`c_withheld`) listed with its reason in `dv/coverage/known_misses.txt` | `make coverage` |
| functional cover points of the test plan | every bin | every bin (88 bins in six cover points) | `make coverage` |
| formal proofs | pass | 13 tasks pass: FIFO, credit counter, rfa_dedupe (2 requesters, window 4), rfa_tracker (4 entries) and the rfa_cache_tags tag stage (2 sets of 2 ways) without bound, the rfa_coh held-snoop answer by bounded runs (2 miss buffers and 2 snoop slots to depth 50, 1 miss buffer and 4 snoop slots to depth 70), one cover task | `make formal` |
| mutants | every row killed or proved, at most two waived | 36 rows (18 control, 18 data): 33 killed, 1 proved equivalent with eqy, 2 waived; all ten units in CI | `make mutants` |
| rumur models | pass | 18 runs: 6 pass, and each of the 12 counterexamples is found again with its fix off | `make model` |
| CI time on the 8-core machine | about 30 minutes | 2,473 s (41 minutes) for `.ci/run` on a clean clone, with a unit layout on two cores beside it, so over the aim | `make ci` |

Synthesis and layout are on ASAP7 at 2.35 ns (425 MHz). Synthesis figures are
timed before placement, on data pins only. A unit run alone gets the 700 ps
link delays on every port, so only the whole-block run times the paths
between units. The whole-block run was made on a revision before the last
RTL changes of this release (see `doc/implementation.rst`).

| design | cells | area | worst setup slack, slow corner | worst hold slack, fast corner | make target |
|---|---|---|---|---|---|
| rfa_top (earlier revision) | 581,412 and 47 RAM macros | 86,731 um2 | -961.1 ps | -1.4 ps | `make synth` |
| rfa_tracker (before the bank hold) | 163,597 and 5 RAM macros | 21,208 um2 | +56.9 ps | -10.0 ps | `make synth SYN_DESIGN=rfa_tracker` |
| rfa_cache | 174,866 and 24 RAM macros | 28,901 um2 | -505.6 ps, port to port | +23.2 ps | `make synth SYN_DESIGN=rfa_cache` |
| rfa_ingress (earlier revision) | 18,003 | 2,523 um2 | +616 ps | +23 ps | `make synth SYN_DESIGN=rfa_ingress` |

The whole block is past 40,000 cells, so `make pnr` lays it out unit by unit.
Five units have passed layout: every net routed, no router DRC violation, no
negative slack at either corner. rfa_alu, rfa_err, rfa_regs and rfa_sync were
laid out from a revision before their last changes: header defaults and the
build without CAS128, which leave the default build's logic as it was, and
for rfa_sync the monitor arm fix of design review RT5.

| design | cells | area | worst setup slack, slow and fast corner | worst hold slack, slow and fast corner | make target |
|---|---|---|---|---|---|
| rfa_ingress | 20,596 | 2,811 um2 | +373 ps, +734 ps | +62 ps, +33 ps | `make pnr SYN_DESIGN=rfa_ingress` |
| rfa_alu | 13,139 | 1,628 um2 | +354 ps, +1,083 ps | +34 ps, +22 ps | `make pnr SYN_DESIGN=rfa_alu` |
| rfa_err | 3,336 | 452 um2 | +771 ps, +1,215 ps | +9 ps, +21 ps | `make pnr SYN_DESIGN=rfa_err` |
| rfa_regs | 1,500 | 169 um2 | +1,106 ps, +1,416 ps | +6 ps, +22 ps | `make pnr SYN_DESIGN=rfa_regs` |
| rfa_sync | 15,613 | 2,973 um2 | +767 ps, +1,212 ps | +63 ps, +6 ps | `make pnr SYN_DESIGN=rfa_sync` |

The reset check from X of `make netlist-check SYN_DESIGN=rfa_ingress` passes
on its synthesized netlist. `make netlist-check` passes on the `rfa_top`
netlist of the whole-block run: the reset check from X and the smoke test
(ADD to a missing line, ADD as a hit, CAS pass and fail, LOAD, with the hit
answered in 12 cycles) in Icarus Verilog.

## What was run for this release

- `.ci/run` on a clean clone with an empty HOME, on the final RTL and
  benches: `make lint`, `make elab`, `make test` (194 of 194), `make coverage`,
  `make formal` (13 tasks) and `make mutants` (all ten units) pass, in
  2,473 s. The commits after it change only documents.
- `make model`: all 18 runs as expected.
- `make synth` of the whole block, once, on the earlier revision named above
  (it finished, with negative setup slack). Per-unit `make synth` of
  rfa_tracker, rfa_cache and rfa_cache_tags on revisions of this release.
- `make pnr` of rfa_alu, rfa_err, rfa_regs, rfa_sync and rfa_coh (which
  failed), and earlier of rfa_ingress. rfa_dedupe, rfa_tracker, rfa_cache and rfa_resp
  were not laid out.
- `make netlist-check` on the whole-block netlist: passes.
- Not run for this release: `make synth` of the final RTL, layout of the
  whole block, and `make netlist-check` on a netlist of the final RTL.

## Known issues

Each line is a miss, a weakness or a check not yet run, with its reason.

- The whole block misses 425 MHz after synthesis. `make synth` (one run, on
  the earlier revision named above) gives -961.1 ps of setup slack at the
  slow corner, so about 3.31 ns (302 MHz) before placement. The path runs
  from the cache's fill-done register through the tag stage's next way state
  and set-usable flags into the tracker's miss pick. Taking the set-usable
  flags from the registered way state is the change we would try first. It
  is not made, and the final RTL has not been synthesized as a whole (a run
  takes about two hours). Before placement the worst hold slack is -1.4 ps,
  on the tracker's operand RAM write data.
- Layout has passed for rfa_ingress, rfa_alu, rfa_err, rfa_regs and rfa_sync
  only.
  rfa_coh failed in clock tree synthesis: hold repair inserted 11,265
  buffers and stopped at the flow's buffer limit, with about -298 ps of hold
  on the flops that take s_hgnt and s_snp data straight from the ports. The
  40 ps minimum input delay does not include the clock tree's insertion
  delay, so the constraints, not the RTL, need the change. It is not made.
  rfa_dedupe, rfa_tracker, rfa_cache and rfa_resp have not been
  laid out. `make netlist-check` has run only on the netlist of the earlier
  revision, without timing.
- CI took 2,473 s, past the half-hour aim, measured with a unit layout on
  two cores beside it. `make mutants` is the long pole (1,693 s for the 34
  rows of all ten units, three at a time), and `make formal` now takes about
  six minutes because of the four-slot coh task.
- rfa_cache misses its port-to-port budget when timed alone: the snoop line
  runs through the snoop match, the victim pick and the lookup of one cycle
  to the lookup state, -505.6 ps at the slow corner against the 950 ps that
  the two 700 ps port delays leave. Its paths between registers have +763.6
  ps. Only a whole-block run times that path against its real neighbours.
- rfa_tracker meets 2.35 ns before placement by only +56.9 ps (issue limit to
  a chain's queued count), and its operand RAM write data has -10.0 ps of
  hold before placement, where the flow has not yet added hold buffers. The
  tracker run was made before the bank hold added a fifth age picker, so the
  tracker as shipped has no timing figure.
- The response bound of the specification is derived, not proved. The
  worst-case bench `top_bound` reaches 2,075 of 6,030 cycles without RETRY
  and 4,921 of 9,230 with it. The limit of 68 ways that
  `a_way_wait_bounded` allows to pass a waiting chain is reasoned, not
  proved.
- The set-pressure yield serves the single oldest waiting chain across all
  sets, so sets under pressure without snoops can wait on each other, which
  the bound's wait term does not count. A re-acquire after a snoop ignores
  head age while its set has no free way. Both are reasoned, not seen in a
  run.
- The bank hold of the oldest ready head counts the completion slot as a
  condition of readiness, so an integer head could wait behind FADDs picked
  every cycle. This is reasoned, not tested.
- The held-snoop bound is checked by bounded runs only: 29 cycles with 2
  miss buffers and 2 snoop slots to depth 50, and 54 cycles with 1 miss
  buffer and 4 snoop slots to depth 70 (about 6 minutes, under a 900 s
  limit that a heavily loaded machine may exceed). Both count only the
  cycles rfa_coh itself spends. Two cases are assumed in the proof and
  asserted in simulation rather than prevented by the design: repeated miss
  buffer allocation on a held way, which would let writeback read-outs
  overtake the snoop's read-out, and a line returned to a snoop slot before
  its read-out is taken.
- The cache hands a yielded way, or a way freed at a snoop read-out while a
  chain of its set waits, to a new miss one cycle before the tracker hears
  that the old chain lost it, so two chains name the way for one cycle. The
  tracker proof's assumption allows that overlap only when no miss timeout
  names the way in the same cycle, and that condition is asserted in
  simulation, not proved. The proof's lookup assumption and the checker
  `a_lookup_way_free` accept the same overlap for a lookup of the new miss
  line.
- Other tracker-to-cache messages that name a set and way (the set-pressure
  request, for example) have not been checked against the one-cycle window
  after a yield read-out in which a stale chain end was found (design review
  RT7), and no top-level test reaches that case.
- A way can be picked as a victim in the cycle between a quarantine request
  and rfa_err taking it. It then carries a new line while quarantined until
  the quarantine scan evicts it.
- The cover `c_withheld` is not reached, with its reason in
  `dv/coverage/known_misses.txt`: it needs a SYNC corrupted in two bits that
  parity misses, which is outside the fault model, and the specification
  gives no outcome for it. A probe of that case saw the unit return one
  credit too many (9 of 8).
- The specification does not fix the SECDED code (so a syndrome cannot be
  predicted from it), when a quarantined line is written back, how a
  BAR_STAGE write orders against barrier operations in flight, or what
  happens to an error that arrives in the cycle of a W1C clear of a log.
- The testbench takes its encodings from the RTL's definitions header, so
  the tests are not independent of the design on those values.
- The requester models accept an identical duplicate response without
  checking that a resend asked for it. Only the `top_replay` bench counts
  responses per request, and only `top_monitor` counts WAKEs against the
  model.
- The hold count is checked exactly only by the white-box bench `top_hold`,
  because every count up to four gives a legal order at the ports.
- Three or more SRAM flips piling up in one row between rewrites are beyond
  SECDED and can be miscorrected silently. The fault tests keep at most one
  flip pending per row.
- Barrier arrivals are sustained at about one every two cycles, because the
  barrier table has one port.
- When the pool is completely empty, admission resumes one cycle after
  entries are freed, so a request in that cycle gets RETRY.
- The m_snprsp sender keeps its own credit counter and parity generator
  instead of `rfa_link_tx`, and the s_hgnt receiver keeps a credit balance
  that is always zero.
- `rtl/rfa_cache.v` (854 lines) and `rtl/rfa_tracker_chain.v` (754 lines)
  are past the 600-line guide. Some header parameters of the cache and
  tracker units still repeat defaults (way-state, snoop-kind, read-kind and
  pseudo-kind widths, the event and hold channel counts) instead of taking
  shared macros.

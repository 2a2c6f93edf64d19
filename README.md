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
place, the three cycle targets are met in the benches, and the whole block
meets 425 MHz in synthesis with 244.2 ps to spare at the slow corner. The
units rfa_cache and rfa_dedupe have no passing layout of this RTL, because
their detailed routing needs more memory than this machine has (see the
known issues).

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
  CREDIT_GRANT, credited resends sent ahead of first acquires in the order of
  their CREDIT_GRANTs, writeback read-outs in the order they were asked for,
  four snoop slots served round-robin, the bounded snoop hold and miss
  timeouts.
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
| `make perf-hit-latency`, `make perf-contended-add`, `make perf-distinct-miss` | one test of the bench `top_targets` each, run in `<BUILD>/perf`, printing its figure against the target. It fails when the figure misses the target, also for a listed test. | no |
| `make model` | the 30 rumur runs of the two models in `dv/murphi`, about 25 minutes on one core. It needs the `rumur` package and a C compiler. | no |
| `make synth` | the OpenROAD flow on ASAP7 for `rfa_top`, or for one unit with `SYN_DESIGN=<unit>`. It needs the flow and its ASAP7 platform in `FLOW_HOME` (default `/opt/orfs/flow`), and OpenSTA (`sta`) on PATH for the timing report. | no |
| `make pnr` | layout of the ten units one after another, or of one with `SYN_DESIGN=<unit>`. The units past 40,000 cells are laid out at the reduced sizes of `syn/config.mk` (rfa_cache with 8 sets, rfa_dedupe with 32 requesters, rfa_coh with 4 miss buffers and 2 snoop slots, rfa_tracker and rfa_resp with 16 entries), with every pick, CAM and queue of the full unit kept. At these sizes the RAM wrappers build the cache data banks and the writeback RAM of rfa_coh from flops, because each is at most 4,096 bits, while the tracker operand RAM and the response pools of rfa_dedupe stay macros (implementation note, Reduced sizes). The check after routing runs `openroad` from PATH. | no |
| `make netlist-check` | the reset check from X and the smoke test on the `rfa_top` netlist that `make synth` left (or on `NETLIST=<file>`), in Icarus Verilog. It needs `iverilog` on PATH and the ASAP7 cell models in `FLOW_HOME`. With `SYN_DESIGN=<unit>` it runs the reset check alone on that unit's netlist, and with `SYN_VARIANT=pnr` it takes the routed netlist that `make pnr` left. | no |
| `make boundary-check` | OpenSTA on the whole-block netlist that `make synth` left (or on `NETLIST=<file>`), at the slow corner. It fails when a signal between two units arrives later than 700 ps, or than its larger share in `syn/constraint.sdc` for the timing exception of rfa_resp, and prints the worst bit of each bus. It needs `sta` on PATH and the ASAP7 platform in `FLOW_HOME` for the libraries, and takes about a minute. | no |
| `make format` | Verible formatting of the RTL and checker files in place | no |

`make ci` runs the test run, the mutants, the proofs, lint and elaboration in
one make of `JOBS` jobs, and then judges the test run for `make test` and
`make coverage`. The bench runner, the mutant runner and the proofs take
make's job tokens for their parallel tasks, so the long proofs and the
mutants overlap the benches and no more than `JOBS` tasks run at once. A test
listed in `dv/known_failures.txt` does not fail `make test` only when it fails
with the message listed for it. A bench whose simulator stops fails
`make test`.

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
The test, coverage, proof and mutant figures are from the `.ci/run` of
232f016 (see What was run for this release).

| figure | target | measured | make target |
|---|---|---|---|
| uncontended hit latency, s_req flit to m_rsp flit, every opcode that can hit | at most 14 cycles | 13 cycles for every opcode, FADD included | `make perf-hit-latency` |
| contended 64-bit ADD to one word from 64 requesters, after warm-up | at least 0.9 per cycle | 1.000 per cycle | `make perf-contended-add` |
| ADDs to distinct missing lines in a full cache, home latency 120 cycles to GRANT beat 1 and to WB_ACK | at least 0.12 per cycle | 0.122 per cycle | `make perf-distinct-miss` |
| 1% flit drops, 1 in 1000 flits with a bit flip, SRAM single and double flips, home poison and RETRY, eight fixed seeds of 20,480 requests from 64 requesters | no lost or duplicated update, every error corrected or contained | all eight seeds pass | `make test` (benches `top_faults_seed1` to `top_faults_seed8`) |
| tests | all pass | 403, all pass, none listed as a known failure | `make test` |
| line coverage of the RTL units | 90% | 99.9% (3,301 of 3,305) | `make coverage` |
| branch coverage (if, else and case arms, counted by `dv/coverage/report.py`) | 90% | 99.4% (1,252 of 1,259) | `make coverage` |
| SystemVerilog cover properties | every one | 96 of 96, with no known miss | `make coverage` |
| functional cover points of the test plan | every bin | every bin (88 bins in six cover points) | `make coverage` |
| formal proofs: FIFO, credit counter, rfa_dedupe (2 requesters, window 4), rfa_tracker (4 entries) and the rfa_cache_tags tag stage (2 sets of 2 ways) without bound, the rfa_coh held-snoop answer by bounded runs (2 miss buffers and 2 snoop slots to depth 46, 1 miss buffer and 4 snoop slots to depth 70, both with the writeback read-out turn after 4 cycles in place of 64), the rfa_coh acquire order and resend bound by bounded runs (2 miss buffers to depth 20, 4 to depth 16), one cover task | every task passes | 15 of 15 tasks pass | `make formal` |
| mutants, 52 rows (28 control, 24 data) in all ten units | every row killed or proved, at most two waived | 48 killed, 2 proved equivalent by eqy (rows 25 and 44), 2 waived (rows 8 and 14), none survived | `make mutants` |
| rumur models | pass | 30 runs: 6 pass, and each of the 24 counterexamples is found again with its fix off (run of 367d2dc) | `make model` |
| CI time | about 30 minutes, within 120 on two cores | 1,134 s (19 minutes) for `.ci/run` of 232f016 on eight cores beside a whole-block synthesis and a unit layout. Two cores were timed only on an earlier revision with the earlier `make ci` (4,182 s, beside layouts) | `make ci` |

Synthesis and layout are on ASAP7 at 2.35 ns (425 MHz). Synthesis figures are
timed before placement, on data pins only, with ABC given the period as its
delay target.

| design | cells | area | worst setup slack, slow corner | worst hold slack, fast corner | make target |
|---|---|---|---|---|---|
| rfa_top (this RTL, that of 25e0a58) | 679,459 and 47 RAM macros | 96,876 um2 | +244.2 ps | -1.4 ps, before hold repair | `make synth` |
| rfa_top (e10ba24, before the bound mends) | 679,947 and 47 RAM macros | 96,892 um2 | +244.2 ps | -1.4 ps, before hold repair | `make synth` |
| rfa_top (3a6705e, before the late-free change of rfa_dedupe) | 677,926 and 47 RAM macros | 96,742 um2 | -124.7 ps | -1.4 ps, before hold repair | `make synth` |
| rfa_top (453120f) | 676,361 and 47 RAM macros | 96,046 um2 | +5.0 ps | -1.4 ps, before hold repair | `make synth` |
| rfa_top (48d8f22, keep flag after the victim pick) | 677,293 and 47 RAM macros | 96,268 um2 | -119.0 ps | -1.4 ps | `make synth` |
| rfa_top before the redesign (af0a807) | 617,302 and 47 RAM macros | 90,611 um2 | -1,046.7 ps | -1.4 ps | `make synth` |
| rfa_coh alone, full size (e10ba24, before the first-acquire turn) | 57,488 and 6 RAM macros | not read | +337.4 ps | not read | `make synth SYN_DESIGN=rfa_coh` |
| rfa_alu alone (this RTL) | 11,748 | not read | +363.7 ps | not read | `make synth SYN_DESIGN=rfa_alu` |

The worst path of the whole block runs from the ingress head register into
the hold counts of rfa_dedupe (+244.2 ps), and rfa_tracker keeps +365.2 ps.
On the netlist of this RTL, `make boundary-check` passes: every signal
between two units arrives by 700 ps at the slow corner, the latest being
`rs_cap_value` at 684.2 ps of its 750 ps share, and `rs_rpl_ready` arrives
at 419.9 ps of its 700 ps share. `make netlist-check` passes the reset check
from X on this netlist, but its smoke test fails (see the known issues).

The whole block is past 40,000 cells, so `make pnr` lays it out unit by unit,
the five largest at reduced sizes. A layout passes with every net routed, no
router DRC violation and no negative slack at either corner after routing.
The layouts of rfa_regs, rfa_err and rfa_sync below were made on a copy of
453120f, rfa_ingress on a copy of 540df39 and rfa_alu on a copy of 9312687,
and the RTL of those units is unchanged since. rfa_resp was laid out on a
copy of 8f7ee4c, rfa_coh on a copy of 232f016 and rfa_tracker on a copy of
b515c58, whose RTL and constraints are those of this revision.

| design | size | cells | area | worst setup slack, slow and fast corner | worst hold slack, slow and fast corner | make target |
|---|---|---|---|---|---|---|
| rfa_ingress | full | 20,491 | 2,972 um2 | +54.8 ps, +149.6 ps | +40.4 ps, +37.3 ps | `make pnr SYN_DESIGN=rfa_ingress` |
| rfa_regs | full | 1,378 | 160 um2 | +220.2 ps, +404.8 ps | +54.1 ps, +37.2 ps | `make pnr SYN_DESIGN=rfa_regs` |
| rfa_err | full | 3,192 | 443 um2 | +319.4 ps, +399.0 ps | +78.2 ps, +37.3 ps | `make pnr SYN_DESIGN=rfa_err` |
| rfa_alu | full | 11,780 | 1,536 um2 | +308.0 ps, +395.7 ps | +74.4 ps, +35.1 ps | `make pnr SYN_DESIGN=rfa_alu` |
| rfa_sync | full | 14,600 | 2,892 um2 | +71.8 ps, +316.0 ps | +60.9 ps, +15.1 ps | `make pnr SYN_DESIGN=rfa_sync` |
| rfa_coh | 4 miss buffers, 2 snoop slots | 44,320 | 6,562 um2 | +286.5 ps, +380.7 ps | +55.6 ps, +32.8 ps | `make pnr SYN_DESIGN=rfa_coh` |
| rfa_resp | 16 entries | 25,575 | 3,376 um2 | +23.9 ps, +381.4 ps | +64.0 ps, +35.3 ps | `make pnr SYN_DESIGN=rfa_resp` |
| rfa_tracker | 16 entries | 31,944 | 4,852 um2 | +75.7 ps, +311.6 ps | +44.8 ps, +11.0 ps | `make pnr SYN_DESIGN=rfa_tracker` |

`make netlist-check SYN_DESIGN=<unit> SYN_VARIANT=pnr` passes the reset
check on the routed netlist of each of these eight units.

## What was run for this release

- `.ci/run` on a clean clone with an empty HOME, of commit 232f016 on eight
  cores beside the whole-block synthesis and the rfa_coh layout, in
  1,134 s: `make lint`, `make elab`, `make test` (403 pass, no listed known
  failure), `make coverage`, `make formal` (15 of 15) and `make mutants` (48
  killed, 2 proved equivalent, 2 waived) pass. Later commits change
  documents and the line numbers of nine mutant rows, whose text is
  unchanged and which the runner finds by text.
- The new tests of the held-pick room, the completion turn, the
  first-acquire turn and the chain end pick on copies of the RTL without
  their change, as deliberate test bugs outside the product. Each fails
  there, and the design review gives the failures (Review of the bound
  mends). `top_slow_mesh` passes on the RTL with and without the changes.
- `make synth` of the whole block on 25e0a58, whose RTL and constraints are
  those of this revision, then `make boundary-check` (pass) and
  `make netlist-check` (reset check pass, smoke test fail) on its netlist.
- `make pnr SYN_DESIGN=rfa_resp` on a copy of 8f7ee4c (pass, 49 minutes
  with two flow cores), `make pnr SYN_DESIGN=rfa_coh` on a copy of 232f016
  (pass, 58 minutes with four flow cores, peak 14.7 GB in detailed
  routing), and `make pnr SYN_DESIGN=rfa_tracker` on a copy of 232f016
  without the hold margin (setup +64.2 ps, hold -1.3 ps at the fast corner,
  fail) and on a copy of b515c58 with it (pass, 39 minutes with six flow cores, peak 12.3 GB in detailed
  routing). `make netlist-check
  SYN_DESIGN=<unit> SYN_VARIANT=pnr` on the routed rfa_resp, rfa_coh and
  rfa_tracker (pass).
- `make pnr` of rfa_regs, rfa_err and rfa_sync was last run on 453120f,
  rfa_ingress on 540df39 and rfa_alu on 9312687, whose RTL of those units
  is that of this revision. rfa_cache and rfa_dedupe were last laid out on
  77a43be and dd36aa2 (see the known issues).
- Not run for this release: `make model` (last run on 367d2dc; neither
  model covers the changes of this revision), and fault seeds 9 to 40 (last
  run on 453120f).
- No release tag was made, because two units have no passing layout of
  this RTL.

## Known issues

Each line is a miss, a weakness or a check not yet run, with its reason.

- rfa_dedupe alone was synthesized on this RTL at full size and at the layout
  size, and only its paths from `dq_rid`, `dq_seq`, `dq_ack` and `dq_valid`
  were read (implementation note, Late frees). At full size the worst of them
  ends at the output `dd_cap_ready` (+150.8 ps) and the worst into a register
  at `hold_count_reg` (+478.2 ps). The other paths of the unit run were not
  read.
- rfa_cache and rfa_dedupe have no passing layout of this RTL. rfa_cache at 8 sets (144,090 cells after synthesis, its data banks
  built from flops) was laid out on a copy of 77a43be, before the FADD
  answer, the victim read-out change and the completion-queue entry kept
  for the held pick. After global routing it had -67.6 ps of setup slack at the slow corner, on the path
  from `is_valid` to `ca_cmp_ok_fp`. Timed again with the 650 ps share of
  `ca_cmp_ok_*` (an OpenROAD run on the database after global routing, with
  parasitics estimated from placement), its worst slack is +2.5 ps, at the
  output `ca_fill_ready`. Detailed routing was killed by the kernel for
  memory at 23.6 GB, 10% into its first iteration with four threads. This
  is the second layout of rfa_cache that ended short of routing (the first
  stopped in clock tree synthesis), so this machine cannot route it at that
  size. In the whole-block synthesis of this RTL rfa_cache keeps +416.0 ps.
  rfa_dedupe at 32 requesters (dedupe RTL of this revision) had +37.0 ps
  of setup slack at the slow corner after global routing, where the RTL
  before the late-free change had -6.33 ps, and its detailed routing was
  killed by the kernel for memory at 17.6 GB, halfway through its first
  iteration with 9,549 violations, beside the gate-level smoke test of
  `make netlist-check` (4.2 GB). This is the second layout of rfa_dedupe
  that ended in detailed routing. Layouts run one large
  unit at a time on this machine, and rfa_coh alone peaks at 14.7 GB.
- The signals `rs_cap_*` of rfa_resp keep a share of 750 ps as a timing
  exception (implementation note, Unit budgets). `make boundary-check`
  measured `rs_cap_value` on the whole-block netlist of this RTL at
  684.2 ps, only 16 ps inside 700 ps. It was not measured with the units
  laid out.
- `make netlist-check` fails its smoke test on the whole-block netlist of
  this RTL: `m_hreq_valid` reads X in cycle 18, before the first request
  reaches the unit, so the test stops. The reset check from X passes on the
  same netlist, and the same smoke test passes on the RTL in Icarus
  Verilog, whose four-state values start every register without reset at
  X. We take it for X pessimism of the gate models in the `m_hreq` sender,
  whose arbitration the first-acquire turn changed, but the X was not
  traced to its source, so this is not shown. The smoke test passed on the
  netlist of e10ba24.
- The response bound of the specification is derived, not proved. At the
  shipped sizes, `L` = 120 and `Cr` up to 6 it is 239,771 cycles without
  RETRY, 384,667 with it, 958,619 in a set with a quarantined way and
  1,538,203 there with RETRY, and it grows by 8,209 or 32,785 cycles for
  each cycle of `Cr` past 6. The benches check every request against
  figures that leave out the read-out wait `V`, the grant credit wait `G`,
  the first-acquire wait `Q`, the snoop answer wait `P` and the waits
  inside the line work `E` (6,043, 12,955, 23,707 and 51,355 cycles at
  `Cr` = 1), which is the stricter check. The worst cases of the bench
  `top_bound` are given in the verification plan (Bench top_bound). The
  limit of 68 ways that `a_way_wait_bounded` allows to pass a waiting chain
  is reasoned, not proved. The send wait `S` and the output wait `O` are
  checked in sends by the checkers of rfa_resp and in cycles only by its
  unit benches, and no test targets BH4 or BC2.
- The snoop answer wait `P` rests on a derivation and on scratch
  simulations of the snoop sender and of the writeback RAM port, outside
  the repository, not on a test of the product. Its RAM port wait `Wp`, for
  a snoop answered from a writeback slot, is derived at three and four
  `m_hreq` credits only. At five or more credits the writeback starts are
  not limited by the credits, and neither `Wp` nor `B` is derived there.
- The writeback wait `W` (76 cycles) and the read-out turn `T` (47 cycles)
  of the response bound are derived and not checked by a test. The 34-cycle
  wait of the cache inside `T` is asserted in every bench. A request that
  joins a chain after its miss buffer timed out waits for the late grant, so
  a home that never grants leaves it waiting (design review CO4).
- The first-acquire wait `Q` adds the waits of up to 16 first acquires,
  each taken from bounded runs of the `m_hreq` sender alone at 3, 4 and 8
  credits with at most four resends, in a scratch harness outside the
  repository. `make formal` checks only that a writeback start passes a
  first acquire at most once (`coh_order`, at 4 credits). The checker
  `a_first_wait_bounded` checks the wait at the head in every bench, but
  only while the home returns every `m_hreq` credit in the cycle after its
  flit.
- Timeout RETRYs and replays are sent only from an empty completion queue,
  so beside a stream of completions they wait for as long as it lasts.
  Neither answers an admitted request within the assumptions of the
  response bound (a miss timeout is outside them, and a replay answers a
  copy), so `B` does not cover them.
- The acquire order and the resend bound are proved by bounded runs only
  (depth 20 at 2 miss buffers, 16 at 4), and the held-snoop bound likewise
  (2 miss buffers and 2 snoop slots to depth 46, 1 miss buffer and 4 snoop
  slots to depth 70). The held-snoop runs build rfa_coh with the writeback
  read-out turn after 4 cycles of snoop read-outs, because the shipped 64 is
  beyond their depth. The proofs of the victim pick without its removed
  vetoes assume three rules of rfa_err, rfa_cache_issue and the tracker,
  which only the top-level benches assert.
- The rule of the specification that a chain slot is free again 68 cycles
  after the last response of its line, and that the way of an empty chain
  is back for the victim pick 71 cycles after its last entry is freed, is
  derived. The tracker checkers assert the end wait of every empty chain in
  every bench, but no top-level test checks a RETRY against the rule, and
  no stimulus is known that passes an empty chain over 63 times.
- A credited flit that two flips in the first slice turn into a SYNC can
  return up to `8 - O` credits that the mesh did not lose (design review
  SW3). The overfill drop keeps the input buffer safe, and no test reaches
  the case.
- The bench `top_hazards` reaches the cases of design review TP1, TP2 and
  TP6 at the ports. On copies of the RTL with one guard removed, the
  crowded-set test trips `a_chain_way_unique` without the LOST of I3, and
  the timed-out-line stream test fails without the rule that only an
  admitted request holds a chain and with the I2 record veto restored. The
  HELD report of a PEND way under a snoop wait was proved dead by the
  tracker proof (`a_no_start_on_pend_way`) and removed. The interface
  specification does not say from which cycle a chain of another line
  counts as waiting at a snoop read-out, and in 5 of 60 trials the snooped
  line took the way ahead of an ADD sent one or two cycles earlier.
- The bench `top_victim` reaches RT11 in the cycle of the quarantine request
  and in the next, the snoop-take veto, the `ca_set_usable` veto, the TP5
  recheck at the scrub take and the RT7 drop of a stale chain end. A copy of
  the RTL without any one of the first four guards trips an assertion in
  it. Without the RT7 drop nothing fires, also with `a_chain_way_pinned`,
  and no proof covers the case, so no run shows that guard is needed. The
  yield take record veto is reached only by the unit bench `rfa_cache`,
  where `a_victim_not_held` fires without it.
- The TP4 dirty-flag guard is reached by no test and is not proved dead. A
  read-out is chosen only when no atomic on its way is in flight up to its
  write, and its bank read comes four cycles later, so the flag taken from
  the way-state registers would be the same. This reason lies outside the
  tag-stage proof.
- The five tests of `top_tagstage` also pass on the RTL before the
  registered victim candidate. The first test reads the snoop answer's
  prefix at the ports, but the two RTLs differ there only in cycle offsets
  that the interface specification leaves free, so no run shows that the
  tests reach the case of design review TR1.
- `top_progress::test_integer_head_beside_fadd_streams` reaches an integer
  head that the completion slot keeps back beside four FADD streams, and the
  head now gets the bank hold (worst integer ADD 102 cycles, 6,745 before
  the change). The single-stream test `test_integer_head_on_fadd_bank`
  passes on a copy without the bank hold with the same figures, so that
  stimulus never needs the hold. The test allows 15 cycles of hold wait,
  fewer than the 18 picks that the microarchitecture note gives.
- The Murphi pipeline model leaves out yields, scrub, quarantine, the write
  record, the dirty bit, pool and replay. Its victim pick therefore has no
  quarantine, scrub, yield or read-out-accept veto, and the veto on a low
  `ca_set_usable` has no counterexample, because the acknowledge gap and the
  take veto refuse the same picks first. The model also takes a read-out in
  the cycle it is chosen, ends a chain that a miss timeout empties where the
  RTL keeps it for its fill (TP6), checks the line compare of `co_mb_ok`
  only in its run with two miss buffers, and has three lines in a set only
  with three requests and no miss timeout. The message model has one miss
  buffer, so it has no acquire order, no read-out order and no split grant
  queue. Neither model was changed or run for the read-out order, the claim
  in slot 10, the SYNC credit hold, the FADD answer from S10 or the cuts of
  the writeback slot turn.
- A scrub visit that has been owed for two cycles reserves two slots on
  every bank, so an integer stream gives up to four picks to each visit. In
  `top_scrub::test_scrub_idle_lines_dense_stream` (`make test`), at
  SCRUB_INTERVAL 8 and 64-bit ADDs on all eight banks, the stream completes
  0.548 ADDs per cycle while the scrub corrects all 240 flipped lines in
  2,067 cycles against a bound of 2,112. At the reset value of
  SCRUB_INTERVAL (1,024) the cost is at most four picks per 1,024 cycles,
  and the performance targets are measured with the scrub off.
- `top_bank_claim::test_scrub_beside_fadd_streams` (`make test`) corrects
  its 240 lines 2,109 cycles after the scrub enable, 3 cycles inside its
  bound of 2,112, with 0.533 FADDs per cycle beside the scrub. The margin
  was 45 cycles when the bench was written, and no change was made for it.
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
  cores, on an earlier revision with the earlier three-round `make ci`
  (4,182 s). The shared job pool of this revision was not timed on two
  cores.
- `rtl/rfa_top.v` (1,094 lines), `rtl/rfa_cache.v` (752), `rtl/rfa_coh_wb.v`
  (658) and `rtl/rfa_cache_tags.v` (604) are past 600 lines of text. Counted
  without blank lines, comments, port declarations, module parameters and
  named connections, every RTL file is under 600 lines of logic. The
  largest is `rtl/rfa_coh_wb.v` with about 430, and `rtl/rfa_top.v` (about
  360) and `rtl/rfa_cache.v` (about 185) are mostly instances.
- Some header parameters of the cache and tracker units still repeat
  defaults (way-state, snoop-kind, read-kind and pseudo-kind widths, the
  event and hold channel counts) instead of taking shared macros.
- No mutant row falls on the victim pick's remaining registered vetoes, the
  FADD answer from S10 or the cuts of the writeback slot turn, which are
  checked by the guard-removal runs of the design review instead. Rows 46 to
  55 were drawn on the read-out order, the SYNC credit hold, the claim block
  and the late frees. When a fault stops the simulator, every later test of
  its bench fails and the runner names them all as killers, so the killing
  test recorded for some older rows may be one that only failed after the
  stop. Rows 46 to 55 name a test that fails alone, and the older rows were
  not checked.
- The FADD answer from S10 frees the tracker entry two cycles before the
  FADD's write, and the chain end of its line reaches the cache two cycles
  after the write. That margin comes from the register depth of the free
  path of rfa_resp and the tracker, not from a guard of its own. The
  assertion `a_chain_end_after_fadd_write` checks it in every bench. On a
  copy whose free path is two cycles shorter it fires, and the new FADD
  tests pass there with the checkers off, so no port-level check sees the
  lost margin.
- Distinct misses meet their target with little room: 0.122 per cycle
  against 0.12, with a fixed writeback slot turn of 132 cycles against the
  133 that 16 slots allow under a 120-cycle home. A lock of the read-out
  choice in a worse phase, as seen during the design, can take part of it
  back.
- The benches `top_wb_snoop` and `top_wb_turn` take 620 s and 551 s on one
  core, the longest single benches of `make test`.
- Branch coverage leaves 7 arms unhit. One of them is the count test in
  rfa_dedupe for a REPLAY whose owner lookup found nothing while entry 0
  retires, which the
  late-free change keeps so that the unit stays cycle-equivalent. No bench
  reaches it, and whether it is reachable was not shown. The other unhit
  arms were not examined.
- `make model` ran beside the CI runs with `MODEL_TIME_LIMIT=1800`,
  because its longest run (`msg`) took 531 s there, past the default limit
  of 300 s. An idle machine was not timed.

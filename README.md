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

## Features

All ten units are built and connected in `rfa_top`, and every feature below
runs in the top-level tests through the ports.

- ADD, AND, OR, XOR, SMIN, SMAX, UMIN, UMAX, SWAP, CAS and LOAD on 32 and
  64 bits, FADD on FP32 and FP64 (round to nearest even, subnormals kept,
  canonical NaN), and CAS128.
- 64 tracker entries with a line CAM, one chain per line and age-ordered
  issue, so same-line atomics take effect in arrival order.
- A 16 KB, 4-way cache of 64-byte lines in eight single-port banks, SECDED
  per 64 bits, a poison bit per granule, same-granule forwarding so one word
  completes an atomic per cycle, and a background scrub.
- A window of 8 sequences for each of 128 requesters, merge of a copy that
  arrives while its original is in flight, bit-exact replay from a response
  pool kept in two copies, and credit recovery for dropped flits.
- 16 miss buffers with their own writeback slots, home RETRY and
  CREDIT_GRANT, four snoop slots, the bounded snoop hold and miss timeouts.
- 256 hardware barriers with generations and staged member counts, 128
  address monitors with WAKE events, error counters and logs, line
  quarantine, the interrupt, and the APB4 register block (`sw/rfa_regs.h`).
- Build options `ENABLE_FP`, `ENABLE_CAS128` and `ENABLE_SYNC` (all on by
  default).

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, file lists `rfa.f` (default build) and `rfa_min.f` (no FP, CAS128 or sync), `rfa_sva.f` (bound checkers in `rtl/sva/`) |
| `dv/` | cocotb testbench (`dv/tb`), benches (`dv/tests`), test inputs (`dv/tests/cases`), Murphi models (`dv/murphi`), mutants (`dv/mutants`), coverage scripts (`dv/coverage`) |
| `formal/` | SymbiYosys proofs |
| `doc/` | specification (`interface.rst`), microarchitecture, design review, verification plan, model checking, formal, coverage |
| `sw/` | C register header |
| `syn/` | ASAP7 synthesis and layout set-up for the OpenROAD flow |

## Build and test

The test command is:

```
make ci
```

It runs `make lint` (Verilator -Wall and slang on the default and the minimal
build), `make elab` (Yosys reads both builds and fails on a latch, a
combinational loop, an undriven or a multiply driven net), `make test` (every
cocotb bench under `dv/tests` on Verilator with assertions on), `make
coverage`, `make formal` and `make mutants`. CI runs `.ci/run`, which installs
the Python packages and calls `make ci`. The tools expected on PATH are
Verilator 5.052, slang, Yosys with `read_slang` and SymbiYosys.

Other targets: `make perf-hit-latency`, `make perf-contended-add` and `make
perf-distinct-miss` run one target each, `make model` runs the rumur models
(outside CI), `make synth` and `make pnr` run the OpenROAD flow on ASAP7
(outside CI).

## Measured results

Figures are in clock cycles, from the cocotb benches on Verilator. Each
performance target has its own make target, and `make test` runs all three in
the bench `top_targets`.

| figure | target | measured | make target |
|---|---|---|---|
| uncontended hit latency, s_req flit to m_rsp flit | at most 14 cycles | 12 cycles | `make perf-hit-latency` |
| contended 64-bit ADD to one word from 64 requesters, after warm-up | at least 0.9 per cycle | 1.000 per cycle | `make perf-contended-add` |
| ADDs to distinct missing lines, home latency 120 cycles | at least 0.12 per cycle | 0.126 per cycle | `make perf-distinct-miss` |
| 1% flit drops, 1 in 1000 flits with a bit flip, SRAM flips, three fixed seeds | no lost or duplicated update, every error corrected or contained | all three seeds pass | `make test` (bench `top_faults`) |
| tests | all pass | 154 passed, 0 failed | `make test` |
| line coverage of the RTL units | 90% | 98.5% | `make coverage` |
| branch coverage (if, else and case arms, counted by `dv/coverage/report.py`) | 90% | 97.8% | `make coverage` |
| SystemVerilog cover properties | every one | 43 of 46, the three misses listed in `dv/coverage/known_misses.txt` | `make coverage` |
| functional cover points of the test plan | every bin | every bin but one, listed in `dv/coverage/known_misses.txt` | `make coverage` |
| formal proofs | pass | FIFO and credit counter proved without bound, rfa_dedupe to depth 4, rfa_tracker to depth 8 | `make formal` |
| rumur models | pass | 6 passing runs, and each of the 12 counterexamples found again with its fix off | `make model` |

Mutants (`make mutants`) are 30 one-line faults in `dv/mutants/mutants.csv`,
each run on a copy of the tree against the bench named in its row, after the
same bench has passed on the unchanged tree.
Of the 30 rows, 23 are killed, two are waived (rows 8 and 14, whose faults
make a loop that never ends and hang the simulation at time zero), and five
survive (rows 21, 25, 27, 28 and 30, see the known issues). CI runs the rows
of the units that have no open survivor: rfa_tracker, rfa_cache, rfa_ingress,
rfa_dedupe and rfa_resp. The result of each row is in the table's status
column.

Synthesis has been run on rfa_alu alone (`make synth SYN_DESIGN=rfa_alu`): 11,487 cells,
1,445 um2 and +143 ps of setup slack at the slow corner at 2.35 ns, before
placement. A run of `make synth` on the full rfa_top got through
elaboration, the flow's memory check and coarse synthesis but had not finished
technology mapping when this figure table was written, so the full design has
no cell count or timing yet. Layout (`make pnr`) has not been run.

## Known issues

Each line is a miss, a weakness or a check not yet run, with its reason.

- CI time: on the 8-core build machine, lint, elab and test took about 13
  minutes and the late checks (coverage, formal and mutants, side by side)
  30 minutes or more, past the half-hour aim. The tracker proof alone needs
  about 20 minutes of process time and slows further beside the other late
  checks, so its time limit is 4,000 s.
- Cover points not reached: three SystemVerilog cover properties and one
  functional bin, each with its reason in `dv/coverage/known_misses.txt`.
- Formal: rfa_dedupe and rfa_tracker are checked only to a bounded depth (4
  and 8 cycles), and the tracker proof needs assumptions about the cache's
  ways that are checked only in simulation. The rfa_cache_tags check never
  finishes and is left out of `make formal`, so exclusive ownership at the
  issue and write stages and progress within a bound are checked only by the
  bound SVA in simulation.
- Mutants: rows 21 (rfa_coh_snp), 25 (rfa_alu, in the branch built without
  CAS128, probably equivalent but not proved), 27 (rfa_sync, a barrier row
  repaired by a staging write), 28 (rfa_err, the ERR_LOG syndrome) and 30
  (rfa_regs, the home-error log clear) survive their benches, so the rows of
  rfa_coh, rfa_alu, rfa_sync, rfa_err and rfa_regs are not in `make mutants`
  yet. The drawn rows are 12 in control logic and 18 in data logic, not half
  and half, because each unit's share was rounded down for control. Rows 8
  and 14 are waived: each fault makes a loop that never ends, so the
  simulation hangs at time zero.
- Synthesis of the full rfa_top has not finished (see above), and `make pnr`
  has not been run. Timing at 425 MHz is known only for rfa_alu alone, where
  the low-half add and the FADD rounding stage have little margin.
- The response-time bound in the specification is a paper estimate, and the
  effect of a yielded chain taking its way back before younger waiters on
  that bound has not been worked out.
- The snoop hold relies on rfa_coh sending its hold request for every hold
  the cache arms. By our reading it always does, but no assertion covers it.
- The hold count is checked exactly only by the white-box bench `top_hold`,
  because every count up to four gives a legal order at the ports.
- Three or more SRAM flips piling up in one row between rewrites are beyond
  SECDED and can be miscorrected silently. The fault tests keep at most one
  flip pending per row.
- Barrier arrivals are sustained at about one every two cycles, because the
  barrier table has one port.
- A monitor armed in the same cycle as an event on its line may send one
  extra WAKE.
- When the pool is completely empty, admission resumes one cycle after
  entries are freed, so a request in that cycle gets RETRY.
- Not tested yet: home-channel parity errors and unexpected home messages,
  the contents of ERR_LOG against the injected row, barrier operations under
  flit drops, and the quarantine refusal of the last usable way of a set.
- `rtl/rfa_cache.v` and `rtl/rfa_tracker.v` are near or past the 600-line
  guide (about half of rfa_cache.v is ports and declarations).
- Verible lint (`verible-verilog-lint`) reports style rules and is not run in
  CI.
- The m_rsp and m_evt senders carry the same credit, parity and SYNC logic,
  written twice (in rfa_resp and rfa_sync) rather than as one shared module.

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

## Status

The specification, the shared definitions, the common leaf modules and the
build are in place. The ten units are not built yet, so `rfa_top` drives every
output idle and answers every APB access with PSLVERR.

| part | state |
|---|---|
| specification (`doc/interface.rst`), review table, register header (`sw/rfa_regs.h`) | written |
| shared localparams (`rtl/rfa_defs.vh`) | written |
| RAM wrappers, SECDED, parity, credit counter, FIFO | built, unit tests pass |
| rfa_ingress, rfa_dedupe, rfa_tracker, rfa_cache, rfa_alu, rfa_coh, rfa_sync, rfa_resp, rfa_err, rfa_regs | not built |

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, file lists `rfa.f` (default build) and `rfa_min.f` (no FP, CAS128 or sync), `rfa_sva.f` (bound checkers in `rtl/sva/`) |
| `dv/` | cocotb testbenches (`dv/tests/`), test runner, test inputs (`dv/tests/cases/`) |
| `doc/` | specification, microarchitecture, design review |
| `sw/` | C register header |
| `syn/` | synthesis and layout set-up (not written yet) |

## Build and test

The test command is:

```
make ci
```

It runs `make lint` (Verilator -Wall and slang on the default and the minimal
build), `make elab` (Yosys reads both builds and fails on a latch, a
combinational loop, an undriven or a multiply driven net) and `make test`
(every cocotb bench under `dv/tests`, on Verilator with assertions on). CI
runs `.ci/run`, which installs the Python packages and calls `make ci`. The
tools expected on PATH are Verilator 5.052, slang and Yosys with `read_slang`.

## Measured results

None yet. The targets of the requirements (contended 64-bit ADD at 0.9
completions per cycle, uncontended hit latency of 14 cycles, distinct-line
misses at 0.12 completions per cycle with a 120-cycle home latency, and
exactly-once execution under flit drops and bit flips) are not measured until
the units are built.

## Known issues

- The ten units are not built, so no atomic executes and none of the targets
  is measured.
- `make coverage`, `make formal`, `make mutants`, `make model`, `make synth`
  and `make pnr` do not exist yet.

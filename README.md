# Wodonga-LSU

Wodonga-LSU is the load-store subsystem of a 4-wide out-of-order RV64GC core,
written in SystemVerilog. It tracks register values at decode, so that loads
with an sp, s0, gp, tp, PC-relative or other known base get their addresses
before dispatch and issue early into an 8 KB stack cache or the 32 KB L1 data
cache. It holds 64 loads and 48 stores and ends at a MESI port on the L2. The
scheme follows *Early Load Address Resolution Via Register Tracking*
(Bekerman et al.), sections 2 and 3.

```
            decode group (4 uops)                      issue, writeback, commit, flush
                    |                                              |
        +-----------v-----------+      +---------------------------v---------------+
        | tracker wd_rvt        |      | load queue wd_lq      store queue wd_sq   |
        |  LVT, T1/T2, learning |      |  64 entries,           48 entries,        |
        |  checkpoints wd_ckpt  |      |  2 load pipes          store pipe,        |
        +-----------+-----------+      |  replay, results       forwarding, AMOs   |
                    | D+3              |                        commit buf wd_cb   |
        +-----------v-----------+      +----+-------------+-----------+-----------+
        | early address wd_eau  |  claim    |             |           |
        |  micro-TLB, EIQ,      +---------->+    +--------v---+  +----v-------+
        |  disambiguator wd_fed |  D+4      |    | data cache |  | DTLB       |
        +-----------+-----------+           |    | wd_dc 32KB |  | wd_dtlb 48 |---> page walk
                    | D+4 read              |    +-----+------+  +------------+
        +-----------v-----------+           |          |
        | stack cache wd_sc 8KB +-----------+          |
        +-----------+-----------+                      |
                    |        +---------------------+   |
                    +------->+ miss handling wd_mhu +<-+
                             |  16 MSHRs, snoops,   |
                             |  migration           +------> L2 (5 MESI channels)
                             +---------------------+
```

## Features

- Value tracking of all 31 GPRs (KNOWN, PENDING, UNKNOWN) for 4 uops a cycle,
  with four dependent sp updates in one group at no extra cycle, elimination
  results at D+2, and learning from writebacks and the block's own results.
- 24 branch checkpoints with one-cycle recovery.
- Early address unit with an 8-entry micro-TLB, 16-entry early-issue queue,
  claim decision at D+4 and a 32-entry front-end disambiguator.
- Stack cache (8 KB, 4 ways, 2 reads and 1 write a cycle, two-cycle hit) kept
  exclusive with the data cache (32 KB, 8 ways, 4 banks) by migration.
- Load queue with two back-end pipes, four-cycle hits, reissue, misaligned
  split and merge, store-load and snoop replay.
- Store queue with byte-granular forwarding, split misaligned stores, a
  merging 8-entry commit buffer, AMOs, LR and SC after an ordered start.
- 48-entry DTLB (Sv39, Sv48, four page sizes, ASIDs), page-walk port,
  sfence.vma.
- 16 MSHRs with merging, migration, snoop pipeline and writeback buffer on
  five L2 channels.
- Build options TRACK_ALL_GPRS, STACK_CACHE and FED.

The ports, timing and registers are specified in `doc/interface.rst`, the
unit contracts in `doc/microarchitecture.rst`, the L2 protocol in
`doc/coherence.rst` and the review of the plan in `doc/design_review.rst`.
Software sees the registers through `include/wd_lsu_regs.h`, generated with
the register constants and the register table by `scripts/regs.py` from
`rtl/regs/wd_regs.tsv`.

## Use

The RTL file list is `rtl/wd_lsu.f` (paths relative to `rtl/`), with top
module `wd_lsu` and the three build parameters.

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs `make lint` (Verilator -Wall and slang on the eight builds),
`make elab` (Yosys structural checks on the eight builds), `make test` (the
tracker unit testbench in both tracking builds and the whole top-level suite
on every one of the eight builds) and `make mutants-gate` (the mutant rows of
the tracker and checkpoints). Parallel jobs are sized from `nproc`.

Outside CI, `make coverage` reports line, branch and cover-point coverage,
`make formal` runs the SymbiYosys proofs, `make mutants` runs all 30 mutant
rows, `make regress` runs the random tests and the tracker unit testbench over
200 seeds, `make model` runs the Rumur protocol models, and `make synth` and
`make pnr` run the ASAP7 flow. The verification plan, cover points, proofs
and mutants are described in `doc/verification.rst`.

The test programs in `dv/tests/cases/programs` are built with
gcc-riscv64-unknown-elf and picolibc and run on Spike with `--log-commits`.
Spike is not a Debian package, so the binary shipped in the PyPI package
`spike` is used, which needs Debian's `device-tree-compiler`.
`dv/scripts/wd_programs.sh` rebuilds the committed traces, so CI needs no
simulator.

## Measured results

The figures below were measured in this tree by the make target named.
`make test` prints each one as a `MEASURE` line.

| Figure | Target | Measured | Target of the measurement |
|---|---|---|---|
| sp-based loads resolved early (test programs) | at least 90 % | 100.0 % | `make test` (`programs_measure`) |
| all loads resolved early (test programs) | at least 55 % | 82.3 % | `make test` (`programs_measure`) |
| resolved loads claimed (test programs) | none set | 23.2 % | `make test` (`programs_measure`) |
| early stack-cache hit data | by D+6 | every hit checked at D+6 | `make test` (`early_stack_d6`) |
| data-cache hit latency from issue | 4 cycles | 4 (min and max) | `make test` (`dcache_hit_latency`) |
| 2 back-end loads, 1 store, 2 early loads a cycle | no stall | 0 ready-low and 0 decode-stall cycles in 120 burst cycles | `make test` (`throughput`) |
| worst snoop answer under bursts, misses, migrations | at most 8 cycles | 6 cycles over 1,173 snoops | `make test` (`snoop_burst`) |
| clock, ASAP7 slow corner | 2.5 ns | not measured for the block (see known issues) | `make synth` |
| wd_regs alone, routed | 2.5 ns | setup slack +887 ps (slow), +1340 ps (fast), hold met, 0 DRC | `make pnr` |

The protocol models pass in `make model` (message model on one and two lines,
pipeline model in four cuts, the largest 1.7 million states). In `make formal`
the tracker-soundness proof passes at depth 9 (one uop a group, 4-bit values,
8 tags, 2 checkpoints), the disambiguator proof at depth 8 (`short`), and the
exclusivity proof at depth 22. All three are bounded proofs.

## Known issues

Each line gives the issue and its reason.

- A recovery case seen once in `random_stream` is not explained: after
  `sd x2,16(x3)`, `ld x2,16(x3)` and a recovery to a branch taken after them,
  the reference model had sp KNOWN and the design eliminated nothing that used
  sp. It may be a checkpoint that missed the load's learn. A testbench change
  moved the timing, and no current test reproduces it.
- The full-size design has not been synthesized to the end, so the 2.5 ns
  target is unmeasured for every unit but `wd_regs`. In `make synth` the flat
  run of `wd_lsu` stopped on the MHU fill buffers (16 lines of 512 bits),
  which are inferred as an array above the flow's 4,096-bit limit and must be
  recoded as flops with explicit enables. A flat run of `wd_rvt` alone had not
  finished ABC after 85 minutes, and a hierarchical run of `wd_lsu` was
  stopped before it finished.
- `make pnr` covers `wd_regs` only. Every other unit is above 40,000 cells or
  not yet synthesized, and reduced-size configurations are not written.
- Coverage (`make coverage`, 90 % of lines and branches) is not built, and
  `make formal` is not yet in CI (its three proofs take about 35 minutes).
- Mutants: all 30 rows are drawn, but only the tracker and checkpoint rows
  (6) run in CI, because those are the only units with a unit testbench of
  their own. The other 24 rows have not been run.
- Each reduced build runs one smoke test, not the whole suite.
- The load queue holds the two oldest pending replays. If three or more
  performed loads of one invalidated line are pending and the core commits
  two of them in the cycle after the invalidation, the third replay can be
  withdrawn by a commit in the next cycle (same-address load-load order).
- A learn from a back-end load whose data is stale (it passed an older store
  and is later replayed) makes registers KNOWN with that value until the
  replay squashes the dependent uops. The soundness assertion of the tracker
  checker judges against the in-order values, so it can fire in such windows.
- Checkpoints store versions and the four base states but not known bits of
  the other registers, which the recovery rule never reads.
- The MHU keeps a line for a fixed 16 cycles after a migration before it may
  migrate back, instead of waiting for the first waiter, so livelock is not
  strictly excluded when a replay takes longer.
- GetM never sets the S hint.
- The L2 model's second agent invalidates lines but never writes new data, and
  the top-level tests do not yet cover satp writes, Sv48 superpages,
  ASID-specific sfence.vma, misaligned AMOs and non-cacheable errors. The test
  programs touch too few lines to cause evictions; evictions are covered by
  `evict_then_miss` and `snoop_burst`.
- CI takes about 20 minutes on 8 cores (lint and elab 9 minutes, test and
  mutants 10 minutes), above the 10-minute aim.

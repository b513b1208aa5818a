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

## 1. Features

- Value tracking of all 31 GPRs (KNOWN, PENDING, UNKNOWN) for 4 uops a cycle,
  with four dependent sp updates in one group at no extra cycle, elimination
  results at D+2, and learning from writebacks and the block's own results.
- 24 branch checkpoints with one-cycle recovery.
- Early address unit with an 8-entry micro-TLB, 16-entry early-issue queue,
  claim decision at D+4 and a 32-entry front-end disambiguator.
- Stack cache (8 KB, 4 ways, 2 reads and 1 write a cycle, two-cycle hit) kept
  exclusive with the data cache (32 KB, 8 ways, 4 banks) by migration.
- Load queue with two back-end pipes, four-cycle hits, reissue, misaligned
  split and merge, and store-load and snoop replay owed per entry, so no
  number of performed loads of one line can lose a replay.
- Store queue with byte-granular forwarding, split misaligned stores, a
  merging 8-entry commit buffer, AMOs, LR and SC after an ordered start.
- 48-entry DTLB (Sv39, Sv48, four page sizes, ASIDs), page-walk port,
  sfence.vma.
- 16 MSHRs with merging, migration, snoop pipeline and writeback buffer on
  five L2 channels. Fills, lookups, wakes, grant acknowledgements and
  writeback drains rotate over their requesters with stated wait bounds.
  Snoops of a line wait, for a bounded time, while an atomic completes on its
  freshly installed line, while an LR's reservation waits for its SC, and
  while the load whose miss fetched the line reads it. A held line is never
  a victim, evictions have a wait bound behind snoop answers, a migrated line
  stays until its first waiter completes or is gone, and GetM carries the S
  hint on an upgrade.

The ports, timing and registers are specified in the Interface
Specification, the unit contracts in the Microarchitecture document, the L2
protocol in the Coherence Protocol document and the review of the plan in
the Design Review. Software sees the registers through
`include/wd_lsu_regs.h`, which `scripts/regs.py` generates from
`rtl/regs/wd_regs.tsv` together with the register constants and the register
table.

## 2. Build options

Three parameters of the top module select the build. They are listed below.

| Parameter        | Default | When 0                                                                      |
|------------------|---------|-----------------------------------------------------------------------------|
| `TRACK_ALL_GPRS` | 1       | only sp and s0 are tracked, and other bases are never known                 |
| `STACK_CACHE`    | 1       | no stack cache, and every access goes to the data cache                     |
| `FED`            | 1       | no disambiguator, and an early load is claimed only with no store in flight |

Every one of the eight combinations must lint, elaborate and pass the suite.
`make lint`, `make elab` and `make test` run all eight, and the known issues
below list every exception. The targets of section 4 apply to the full
build (111), and the other builds print their figures without a pass mark.

## 3. Use

The RTL file list is `rtl/wd_lsu.f` (paths relative to `rtl/`), and the top
module is `wd_lsu`. CI runs `.ci/run`, which runs `make ci`. The make
targets are listed below.

| Target             | Content                                                            | In CI |
|--------------------|--------------------------------------------------------------------|-------|
| `make lint`        | Verilator `-Wall` and slang on the eight builds                    | yes   |
| `make elab`        | Yosys structural checks on the eight builds                        | yes   |
| `make test`        | tracker unit testbench and the top-level suite on the eight builds | yes   |
| `make coverage`    | line, branch and cover-point coverage of every run of the suite    | yes   |
| `make formal`      | the three SymbiYosys proofs                                        | yes   |
| `make mutants`     | every row of the mutant table                                      | yes   |
| `make formal-pair` | tracker soundness proof with two uops a group                      | no    |
| `make regress`     | random tests: 200 seeds on builds 111 and 000 and the tracker unit testbench, 50 on the other six | no    |
| `make model`       | Rumur protocol models                                              | no    |
| `make synth`       | ASAP7 synthesis of every unit and timing of the block              | no    |
| `make pnr`         | ASAP7 layout, unit by unit                                         | no    |

`syn/run.sh gate` and `syn/run.sh gate-test` run the gate-level checks on a
netlist of `make synth`. The Verification document describes every check.

The test programs in `dv/tests/cases/programs` are built with
gcc-riscv64-unknown-elf and picolibc and run on Spike with `--log-commits`.
Spike is not a Debian package, so the binary shipped in the PyPI package
`spike` is used, which needs Debian's `device-tree-compiler`.
`dv/scripts/wd_programs.sh` rebuilds the committed traces, so CI needs no
simulator.

## 4. Measured results

The figures below were measured in this tree by the make target named, on
the full build unless a row says otherwise, and `make test` prints each of
its figures as a `MEASURE` line. The figures of the CI targets come from the
last clean-clone run of `.ci/run` (commit 460d57f). The Verification document describes every run.

| Figure                                              | Target                       | Measured                                                                                  | Make target                               |
|-----------------------------------------------------|------------------------------|-------------------------------------------------------------------------------------------|-------------------------------------------|
| sp-based loads resolved early, test programs        | at least 90 %                | 100.0 %                                                                                   | `make test` (`programs_measure`)          |
| all loads resolved early, test programs             | at least 55 %                | 73.2 %                                                                                    | `make test` (`programs_measure`)          |
| resolved loads claimed, test programs               | none set                     | 28.9 %                                                                                    | `make test` (`programs_measure`)          |
| early stack-cache hit data                          | by D+6                       | every hit checked at D+6                                                                  | `make test` (`early_stack_d6`)            |
| data-cache hit latency from issue                   | 4 cycles                     | 4 cycles                                                                                  | `make test` (`dcache_hit_latency`)        |
| 2 back-end loads, 1 store, 2 early loads, in bursts | no stall                     | 0 ready-low and 0 decode-stall cycles in 120 burst cycles                                 | `make test` (`throughput`)                |
| the same mix offered for 2,000 cycles               | no refusal                   | 0 refusals                                                                                | `make test` (`sustained_throughput`)      |
| worst snoop answer from acceptance                  | at most 8 cycles             | 6 cycles over 1,082 snoops, 6 on every build                                              | `make test` (`snoop_burst`)               |
| worst snoop answer from the offer, line not held (no hold of Interface Specification section 7.1 on the offered line or on the line of a snoop ahead of it on the channel) | at most 8 cycles             | 9 to 13 cycles on the eight builds (111: 11 and 9) | `make test` (`snoop_burst_offer`, `snoop_stress_offer`) |
| fill under a back-to-back stream of snoops          | fill starts within the bound of Interface Specification section 7 | acknowledgement at most 30 cycles after the last grant beat, result at most 36 (111 and 000) | `make test` (`fill_snoop_flood`)          |
| store whose line is snooped right after each grant | written on its first grant in M | one GetM a round, fence done within 5 cycles (111 and 000)                                  | `make test` (`store_snoop_after_ack`)     |
| snoop queued behind a snoop of a reserved line      | at most 136 cycles from offer | 46 to 53 cycles on the eight builds                                                      | `make test` (`snoop_behind_hold`)         |
| worst migration round on one line                  | at most 400 cycles (test)    | 164 cycles                                                                                | `make test` (`migration_progress`)        |
| LR/SC loops against a writing second agent          | every SC on its first try    | 48 of 48, worst lock-line snoop wait 35 cycles (bound 145)                                | `make test` (`lrsc_progress`)             |
| loads against a line taken after every grant        | every load, no stall         | 144 of 144, worst 109 cycles from decode to result, worst snoop wait 15 cycles            | `make test` (`load_progress`)             |
| eviction wait behind snoop answers                  | at most 80 ready cycles      | at most 15 on each build                                                                  | `make test` (`evict_under_snoops`)        |
| load-held line kept from fills to its set           | 24 of 48 rounds reached      | 45 to 48 of 48 on 101, 100 and 000 over seeds 1 to 20, never evicted; without the rule the line was evicted in 46 to 48 rounds | `make test` (`evict_load_held_line`)      |
| `random_system`, 1,200 calls                        | every seed, every build      | default seed on all 8 builds (53 to 96 s, 50 of 50 kinds of system uop, 1,226 to 1,467 evictions, 22 to 27 SC outcomes decided by an eviction); seeds 1 to 10: 10 of 10 on 000, and on 111 9 of 10 before snoops were accepted beside fills (seed 9 failed) | `make test` (`random_system`), `dv/tb/run.sh` |
| random seeds (200 on 111, 000 and unit, 50 on others) | every seed, every build    | on 111: 1,196 of 1,200 for six tests (one checker fault, fixed; three time-outs under memory pressure, pass on rerun); on 000: 951 of 954 run (two of that checker fault, one `a_atomic_done_in_hold`, fixed); `snoop_stress` and `random_stream` 400 of 400 on 111 at commit 62f9629 and 400 of 400 on 000 at commit ea047a9; unit 400 of 400 on older RTL; other builds not run | `make regress`                            |
| block clock, before placement                       | 2.5 ns                       | WC setup +23.6 ps, BC setup +595.3 ps, hold +23.1 ps WC and +12.1 ps BC (1,352,421 cells) | `make synth`, then `syn/run.sh sta`       |
| every unit alone, before placement                  | 2.5 ns                       | with the port budgets of `syn/constraint.sdc`: 9 of 9 units meet (worst +8.9 ps, `wd_sc`), hold and BC setup met in every unit, on the same netlists, timed before three port groups moved; the reduced netlists of `wd_mhu`, `wd_dc`, `wd_sq` and `wd_dtlb` meet the present file (worst +16.2 ps) | `make synth`, then `syn/run.sh sta <unit>` |
| layout, unit by unit                                | routed, 0 DRC, no neg. slack | this RTL before the `wd_lq` and `wd_dc_shared` splits, 0 open nets and 0 DRC on every run: `wd_rvt` (sp and s0, 1 checkpoint, 2 decode slots, 3 learn ports), `wd_sq` (4 entries, 1 commit-buffer entry), `wd_mhu` (1 MSHR, second run, ports unbuffered), `wd_eau` (4 micro-TLB, 8 EIQ, 8 disambiguator entries), `wd_dtlb` (24 entries) and `wd_regs` meet every target, worst WC setup +11.1 ps (`wd_eau`); `wd_sc` (8 sets) WC -65.4 ps on its second run, `wd_dc` (4 ways) WC -34.7 ps on its second run, `wd_lq` (8 entries) WC -65.4 ps on its second run (first -73.2 ps); `wd_sq`, `wd_dtlb` and `wd_dc` laid out with earlier port times | `make pnr`                                |
| gate-level reset check from X                       | every unit                   | every output classed by the port tables (Interface Specification, sections 3 and 10): 9 of 9 unit netlists of `make synth` on this RTL pass, routed netlists not checked | `make synth`, then `syn/run.sh gate`      |
| one top-level test on a unit netlist                | every unit                   | 9 of 9 unit netlists of this RTL pass (the tracker's of 09c7396), each with the tests of its earlier runs, for example `wd_rvt` (`four_sp_updates`), `wd_lq` (`snoop_replay`) and `wd_sq` (`forward_bytes`) | `make synth`, then `syn/run.sh gate-test` |
| line and branch coverage, every unit                | 90 % each                    | 100 %, except data-cache lines 99.4 % and branches 98.1 %, stack-cache lines 99.1 %      | `make coverage`                           |
| cover points hit                                    | every point                  | 96 of 96                                                                                  | `make coverage`                           |
| mutants killed                                      | 30, at most 2 waived         | 30 of 30 live rows, none waived                                                           | `make mutants`                            |
| protocol models                                     | pass within 300 s each       | 6 of 6 pass, at most 2,367,733 states and 284 s; 9 of 9 fault runs report an error | `make model`                              |
| CI run time                                         | about 30 minutes             | 1,258 s on 8 cores, 5,930 CPU s (limit about 11,000); 1,077 passed and the 24 listed known failures | `make ci`                                 |

## 5. Known issues

The runs listed in `dv/tests/known_failures.txt` fail, each with the reason
given beside it as a pattern that its FAIL line matches. `make test` reports
such a failure without failing, and fails on any other failure of a listed
run. Each line below gives an issue and its reason.

- A listed run is judged by its FAIL line, which shows only its first error, so a later error of another kind in a run that fails for its listed reason does not fail `make test`.
- Mutant M07 no longer fails its first four tests, because the L2 model's flood check draws a random number every cycle even at rate 0, which shifts the random sequence so that `fed_overflow_recover` never holds two same-side loads in the early-issue queue; `throughput`, added to its row, kills it.
- A constrained LR/SC try can fail once after a hold of its line ended with a second agent's snoop still offered, because no hold of that line starts until that snoop is accepted (Interface Specification, section 7.1, condition 3); `lrsc_progress` saw none.
- The LR/SC progress bound needs the SC to find its line in the data cache, so an SC whose line the core's own stack accesses moved can fail when the migration outlasts its 32 cycles (found by reasoning, not run).
- No test reaches a fill whose set has every way held, so that wait rests on reasoning; in the data cache a fill sees at most five held ways of eight (one shared hold and four load holds, found by reading the RTL), so the wait is not reachable there.
- A load that merged into another access's MSHR has no hold of its own and can miss again after a snoop, though the access that allocated the MSHR completes (Interface Specification, section 7.1).
- `snoop_burst_offer` fails on all eight builds and `snoop_stress_offer` is listed on all eight (`make test`, worst 11 cycles from the offer on 111): the fourth and fifth snoops of a burst of five wait while both snoop slots turn over, a snoop of a line migrating between the caches waits for its fill's install, and snoop ready is low while a fill port that has waited FILL_WAIT cycles has priority or a store install hold is open (Interface Specification, sections 7 and 7.1).
- `evict_during_hold` reaches its case only in the last cycle of each hold (in a traced run every reaching fill was acknowledged exactly 4 cycles after its AMO completed), so a one-cycle shift of fill or hold timing can take its reach away.
- The testbench judges a snoop of a migrating line as not held, because a migration does not show at the L2 port.
- No test counts a load in E1 or E2 in the cycle an older overlapping store resolves, so that meeting point rests on the data checks of the forwarding tests.
- No test counts a store completion in the cycle its uop is squashed, so that rule rests on the core model's check of every completion.
- A snoop of a held line, and every snoop behind it on the channel, can wait up to 145 cycles before it is accepted (Interface Specification, section 7.1), because the constrained LR/SC guarantee and load progress need the holds; the worst measured is 61 cycles from the offer (`random_system` on 000).
- The testbench cannot see the holds, so it classes a snoop as held from the loads and atomics of its line at the core ports, and a snoop refused only in its first offer cycle by another line's load hold counts as not held.
- The reduced layout of `wd_sc` misses WC setup by 65.4 ps in its second run, with unbuffered ports (first run -144.0 ps from `eau_sc_rd_kill` to `sc_mhu_miss`), from `lq_sc_rd_req` to the read enable of a data macro, where three hold buffers and the macro's setup take 168 ps of a path that had 404 ps to spare before placement (`make pnr`).
- The reduced layout of `wd_dc` misses WC setup by 34.7 ps in its second run (first run -87.4 ps), on `mhu_dc_fill` to `dc_mhu_fill_done`, a path through the unit whose 100 ps window port buffers exceeded; the present port times give it 350 ps and unbuffered ports, but it has not been laid out with them, and the load-queue read-response fields of both caches keep windows of 80 to 245 ps for the same kind of path (`make pnr`).
- The reduced layout of `wd_lq` misses WC setup by 65.4 ps in its second run (first run -73.2 ps on the store-data wake), from the stack cache's miss acceptance (`sc_lq_rd_rsp` bit 282) through the near search, a cache-to-MHU-to-cache chain in one cycle that only an RTL change can shorten (`make pnr`).
- The port budget of the stack-cache victim's valid bit leaves about 9 ps to each side before placement (`syn/run.sh sta <unit>`), which wire delay in a joined layout can use up.
- `wd_sq` and `wd_dtlb` were laid out before `dc_cb_wr_ready` and `dtlb_sq_rsp` took their present times, so for those ports their layouts rest on reduced netlists timed before placement with the present file (+99.7 ps and +306.6 ps), because the layouts did not fit in the time (`make pnr`).
- The joined block has not been laid out or timed after placement, because the units are laid out alone and at reduced sizes.
- The data cache's coherence ready can be low for up to 3 cycles in a row (Microarchitecture document, section 4.4), because an atomic refused for a cycle takes the next shared-pipe cycle ahead of coherence lookups.
- The store install hold lasts at most LOAD_HOLD cycles, so a commit-buffer write queued behind other entries for longer can lose its line to a snoop and ask for it again (found by reasoning, not run).
- An atomic that enters the data cache's engine with a fill already in flight waits for that fill, whose steps give way to coherence lookups, so only the atomic's own install is protected by the no-fill rule (found by reading the RTL).
- A page whose leaf PPN is wider than the physical address space never enters the micro-TLB, so early loads of it are always dropped in DROP_UTLB_MISS.
- A store or atomic whose page misses the micro-TLB stays unresolved until the store pipe translates it, so younger loads behind it are dropped in DROP_UNRESOLVED (Interface Specification, section 5.2).
- A planted fault in any one clear term of the data cache's reservation (snoop invalidation, reported invalidation or eviction) is not caught by `random_system`, because another term clears the reservation on the same events; the invalidation and eviction terms together are caught.
- `random_system` takes 71 s alone on build 111 and up to 96 s with three runs at once, because of its set and stack sweeps, and at `OPT_FAST=-O0` it does not fit the 300 s `TEST_TIMEOUT`.
- `make coverage` counts the arms of `if`, `else` and `case` items from Verilator's line points and does not read its separate branch points, so the arms of conditional operators are not in the branch figure (1,404 such points on build 111, 92.9 % to 100 % hit per unit over that build's tests).
- `make regress` takes about 88,000 CPU s, because each `random_system` seed runs about 60 s.
- `spec_amo_acquire` checks acquire order only with the lock line fetched after the second agent's writes, because an atomic that hits its lock line gives the second agent no write to order.
- `review_squash_pregrant` squashes no later than 3 cycles after the grant, so no squashed load in it has a result before its squash.
- The tracker's reduced layout build narrows its ports (two decode slots, three learn ports) and the miss-handling unit's has one MSHR, so their layouts do not cover the full-size in-group chain, learn select and MSHR selects.
- The load queue's layout size (8 entries, the smallest size the unit allows) is above the 40,000 cells of one layout, at 50,195 cells after synthesis and 54,128 placed, and its layout needed 19.7 GB in detailed routing.
- The data cache's reduced layout places the full tag RAM, because its tag macros keep their full width at 4 ways.
- The full-size data cache after its way-count parameter rests on the tests and a comparison of the pseudo-LRU functions, because a Yosys equivalence check did not finish in 20 minutes.
- The split of the load queue into `wd_lq`, `wd_lq_pick` and `wd_lq_settle` is proven equivalent to the module before it only at `ENTRIES` 8, because at the default size the Yosys check ran out of its 6 GB memory limit (Verification document, section 8.3), so the default size rests on that proof and the tests.
- The netlists and layouts of section 4 were made from the RTL before `wd_lq` and `wd_dc_shared` were split, which Verification document section 8.3 proves equivalent at `ENTRIES` 8 and at the data cache's default and 4-way sizes, not at the load queue's default size.
- The gate-level reset check has not run on the joined block netlist (Icarus passed 14 GB) or on any routed netlist of this RTL.
- The reduced miss-handling netlist has 55,185 cells and its layouts 58,644 and 53,871, above the 40,000 of one layout (`syn/config.mk` lists 33,009 from an older RTL); the cause has not been looked into.
- Unit sizes below the defaults are built only for layout and no `make test` run covers them, because the testbench and the block checker assume the default sizes.
- `make regress` has run its release scope only for `random_quiet`, `random_squash`, `reset_traffic`, `snoop_burst`, `forward_bytes` and `lrsc_progress` on 111 and for the first five on 000 (`forward_bytes` to seed 154), because of time; `snoop_stress`, `random_stream` and the tracker unit testbench ran on older RTL, and the other six builds have not run.
- `random_stream+52@000` and `random_squash+40@000` failed `a_atomic_done_in_hold` before the snoop hold register was reworked and pass since; whether their cause was the completion-port wait fixed for `random_squash+126@000` (an atomic's completion held behind younger store completions) was not checked.
- `make coverage` needs `TEST_TIMEOUT` above its 300 s default on a loaded machine, because `programs` ran past it once at a load average above 20.
- `make model` ran its largest configuration in 281 s of its 300 s limit on a loaded machine, so it may time out under load.
- The pipeline protocol model cannot show a victim sent ahead of its snoop answer, because its answers are ready earlier than the RTL's, so only the message model checks that order.
- The protocol models do not check the fill delay behind snoops (at most 3 cycles a snoop at the data cache), the two-in-six snoop acceptance or the eviction bound counted from the answer; those rest on the MHU checker and the top-level tests.
- Tracker soundness (depth 7, and 8 with two uops a group) and the disambiguator proof (depth 8) are bounded, because k-induction fails without invariants that are not written or did not finish.
- Seeded reruns of `random_stream` and `random_quiet` draw the commit-in-result-cycle mode from their seed, so those in `dv/tests/seeds.txt` no longer repeat the commit timing of their original failure.
- A claimed load waiting in the early-issue queue counts as performed from its claim, so an invalidation before its read can replay it needlessly (no loop seen).
- A load squashed in a cycle still makes that cycle's cache, DTLB and forwarding requests, which costs extra walks and line moves but no wrong result.
- Without the disambiguator an LR in flight blocks claims as a store does (Interface Specification, section 5.2), which costs claims only.
- The `killmeet` tests do not check the first cycle a store resolution's replay is shown, because the Interface Specification gives no cycle for that event.
- `review_ninth_cross` dates the second part's E4 from the load port's ready, so its count of reached cases rests on that reading.
- `atomic_l2_error` reaches an L2 error on an SC only after a forced snoop downgrade, because an LR fetches its line with GetM.
- `sustained_throughput` peaks at 23 of 28 store-queue entries, so the disambiguator overflow rule is reached only by `fed_overflow_rule` and `spec_overflow_cycle`.
- The core model dates a snoop invalidation from the first replay of a load of its line, so a store-load replay that it cannot attribute could date one too early.
- The L2 model's second agent writes only doublewords the programs never store and reads only into dead registers, so that the traces stay valid.
- `make elab` does not find an undriven variable, which the slang frontend drives with x, so `make lint` (Verilator `UNDRIVEN`) finds it instead.
- Mutant rows M10, M12 and M17 name a unit parameter (`ENTRY_W`, `ENTRIES`) that replaced the identifier drawn, M22 names the first part of its line after the line was split, and M24 names its line as realigned by Verible, each with the same fault.

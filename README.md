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
  split and merge, and store-load and snoop replay owed per entry, so no
  number of performed loads of one line can lose a replay.
- Store queue with byte-granular forwarding, split misaligned stores, a
  merging 8-entry commit buffer, AMOs, LR and SC after an ordered start.
- 48-entry DTLB (Sv39, Sv48, four page sizes, ASIDs), page-walk port,
  sfence.vma.
- 16 MSHRs with merging, migration, snoop pipeline and writeback buffer on
  five L2 channels. A migrated line stays until its first waiter completes or
  is gone, and GetM carries the S hint on an upgrade.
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
on every one of the eight builds), `make coverage` (line, branch and
cover-point coverage merged from the databases `make test` leaves),
`make formal` (the three SymbiYosys proofs) and `make mutants` (every row of
the mutant table). Parallel jobs are sized from `nproc`, and each stage
prints its wall and CPU time.

Outside CI, `make formal-pair` runs the tracker soundness proof with two uops
a group, `make regress` runs the random tests on the eight builds and the
tracker unit testbench over 200 seeds, `make model` runs the Rumur protocol
models, and `make synth` and `make pnr` run the ASAP7 flow. `syn/run.sh
gate` and `syn/run.sh gate-test` run the gate-level checks of a synthesized unit. The verification
plan, cover points, proofs, mutants and gate-level checks are described in
`doc/verification.rst`.

The test programs in `dv/tests/cases/programs` are built with
gcc-riscv64-unknown-elf and picolibc and run on Spike with `--log-commits`.
Spike is not a Debian package, so the binary shipped in the PyPI package
`spike` is used, which needs Debian's `device-tree-compiler`.
`dv/scripts/wd_programs.sh` rebuilds the committed traces, so CI needs no
simulator.

## Measured results

The figures below were measured in this tree by the make target named.
`make test` prints each one as a `MEASURE` line. Unless a row says otherwise,
they are for the full build and come from the last clean-clone run of
`.ci/run`, made on the current RTL and testbench. The documents changed
after it.

| Figure | Target | Measured | Target of the measurement |
|---|---|---|---|
| sp-based loads resolved early (test programs) | at least 90 % | 100.0 % | `make test` (`programs_measure`) |
| all loads resolved early (test programs) | at least 55 % | 73.2 % | `make test` (`programs_measure`) |
| resolved loads claimed (test programs) | none set | 28.9 % | `make test` (`programs_measure`) |
| early stack-cache hit data | by D+6 | every hit checked at D+6 | `make test` (`early_stack_d6`) |
| data-cache hit latency from issue | 4 cycles | 4 (min and max) | `make test` (`dcache_hit_latency`) |
| 2 back-end loads, 1 store, 2 early loads a cycle, bursts | no stall | 0 ready-low and 0 decode-stall cycles in 120 burst cycles | `make test` (`throughput`) |
| the same mix sustained, every offer accepted over 2,000 cycles | no refusal | 0 refusals; full mix offered in 33.7 % of cycles, longest run 8 cycles; 1.34 back-end loads, 0.67 stores and 1.99 early loads a cycle | `make test` (`sustained_throughput`) |
| worst snoop answer under bursts, misses, migrations | at most 8 cycles | 6 cycles over 1,048 snoops | `make test` (`snoop_burst`) |
| alternating sp and non-sp accesses to one line, worst round | at most 400 cycles | 170 cycles | `make test` (`migration_progress`) |
| large programs at the L2 port (`wd_streams_O2`, `wd_deep_O2`) | none set | GetS 790 and 510, GetM 1,029 and 1,672, PutM 849 and 1,814, clean evictions 455 and 188 | `make test` (`programs`) |
| random tests and tracker unit testbench, seeds 1 to 200 each | every seed passes, on every build | current RTL less the reduced-size parameters of the stack cache and the data cache: build 000 ran all six tests over seeds 1 to 200, with 200 of 200 in `random_quiet`, `reset_traffic`, `snoop_burst` and `forward_bytes`, 198 in `random_stream` (seeds 58 and 65 failed on a fault of the L2 model, which is fixed, and both pass since) and 199 in `snoop_stress` (seed 12 hangs, see the known issues), 9,113 CPU s; build 101 passed `random_stream` and `random_quiet` 200 of 200 and `snoop_stress` seeds 1 to 43, and was stopped there; builds 010, 110, 100, 011 and 001 not run. Earlier, on the RTL before the kill-path rework and the reduced-size parameters, full build: `random_stream`, `random_quiet`, `snoop_stress`, `reset_traffic`, `snoop_burst` and `forward_bytes` 200 of 200 each (10,450 CPU s); unit testbench 200 of 200 with full and with reduced tracking; build 000 stopped after 3 seeds of `random_stream`, and the other six builds not run (about 10,500 CPU s a build); on older RTL the first run failed 13 top-level seeds, which run in `make test` | `make regress` |
| clock, whole block (full build), before placement | 2.5 ns | WC setup slack -56.1 ps (TNS -249.8 ps, 15 failing endpoints), BC setup slack +489.8 ps; hold slack +16.1 ps (WC) and +16.4 ps (BC); 1,336,335 cells | `make synth` (see below) |
| units alone, before placement | 2.5 ns | every unit meets WC setup (synthesis table below) | `make synth`, `syn/run.sh unit` |
| mutant rows killed | 30 of 30, at most 2 waived | all 30 live rows killed, none waived; M14 (line gone) and M25 (does not build) left the table and M31 and M32 were drawn in their place; 347 s and 840 CPU s | `make mutants` (in `make ci`) |
| layout, unit by unit | routed, 0 DRC, no negative slack at WC and BC | no unit has finished a layout with the current SDC (see the layout table below) | `make pnr` |
| gate-level reset check from X, control outputs known | every unit | eight full-size unit netlists of the latest `make synth` run pass (the data cache's from before its way-count parameter); that run's `wd_lq` netlist was not ready, and an earlier full-size `wd_lq` netlist passes; the reduced stack cache (8 sets) and data cache (4 ways) pass; the block netlist is not checked (verification document, section 7.3) | `syn/run.sh gate` |
| one top-level test on a netlist | passes | `wd_mhu` and `wd_sc` netlists of the latest `make synth` run pass `snoop_stress` and one other test each; `wd_regs`, `wd_dc`, `wd_dtlb` and `wd_eau` netlists of an earlier run pass theirs (verification document, section 7.3); `wd_sq` not built for lack of memory, `wd_rvt` and `wd_lq` not run | `syn/run.sh gate-test` |
| line and branch coverage of `rtl/`, every unit | 90 % each | all eight builds merged (496 runs): 100 % of lines and branches in every unit, with the exclusions of `dv/coverage/exclusions.tsv`, except the stack cache's lines at 99.0 % (101 of 102; the uncovered line is the header of the parameterized type class in its package, which holds no statement) | `make coverage` after `make test` |
| cover points hit | every point | 93 of 93 | `make coverage` (same run) |
| make ci, CPU time | under about 11,000 CPU s | about 9,770 CPU s on a clean clone on 8 cores (3,522 s wall, beside a layout, a synthesis and other builds, with two elaborations and two testbench builds at once): lint 137, elab 2,254, test 6,364 (703 passed, and `snoop_stress+12@000` failed as a listed known failure), coverage 25, formal 144, mutants 840 | `make ci` |

The target of 2 back-end loads, 1 store and 2 early loads a cycle without
stalling decode is judged port by port (Interface Specification, section
5.4). The mix is five memory uops a cycle against a four-wide decode, so it
cannot be offered in every cycle. Over a 2,000-cycle window the core model
offers each port whenever decode width and queue occupancy allow, the
back-end ports from a pre-filled pool of decoded loads and stores, and the
block must accept every offer. The reduced builds report their figures
without a pass mark.

The secondary-miss and migration counts that `programs` prints for the large
programs are estimates made by the testbench from the L2 port and the steering
of each access, since the block has no counters for them.

`make formal` passes in 28 s with its four tasks side by side. Cache
exclusivity (task `prove`, two lines, two MSHRs, four writeback entries) is
proved without a bound by k-induction at depth 2, and its cover task `reach`
reaches a migration. Tracker soundness (task `ci`, one uop a group, 4-bit
values, 8 tags, 2 checkpoints) passes bounded at depth 7, and the
disambiguator proof (task `short`) passes bounded at depth 8. `make
formal-pair` proves tracker soundness with two uops a group (4 tags) bounded
at depth 8 in 264 s, the depth abc bmc3 reached within ten minutes (depth 6
with 8 tags). k-induction does not go through for the tracker and
disambiguator proofs, and the verification document gives the reason for
each depth. `make model` passes all six configurations of the protocol
models (1,681,235 states at most, and 281 s at most on a loaded machine
against the 300 s limit) with Debian's `rumur` package, and
`dv/protocol/run.sh <dir> faults` finds an error in each of its six reverted
protocol switches.

`make synth` synthesizes each unit as its own top with the block's SDC,
joins the unit netlists under the block, and times the block before
placement at the slow (WC) and fast (BC) corners, data pins only. Every port
has a maximum delay of 30 % of the period and separate minimum delays (35 ps
at inputs, -25 ps at outputs), each measured from the clock arrival at a flop
of the unit. The block figure above comes from one `make synth` run of the
RTL with the non-cacheable finish change, whose unit netlists were joined
again with `SYNTH_KEEP=1` after the stack cache and the data cache gained
their reduced-size parameters and were synthesized again with
`syn/run.sh unit`. The same run joined with its own stack-cache and
data-cache netlists gives the same WC, BC and hold slacks. The failing
endpoints are of two kinds. Four are the valid bits of the four result
ports, on port-to-port paths from the checkpoint number of
`core_lsu_recover` through the checkpoint row and the load queue's kill
compare to `lsu_core_result` (25 and 26 levels, -56.1 ps and -14.0 ps).
Eleven are the far-search registers of the load queue's ordering unit
(`far_idx_q`, `far_tag_q`), on a path from the snoop slot of the
miss-handling unit through the invalidation compare and the far search
(59 levels, -15.0 ps at worst). The worst path of each unit alone is
listed below, with the unit's own port budgets, from `syn/run.sh unit` or
from `syn/run.sh sta` on the netlists of the same runs.

| Unit | Cells | Area (um2) | WC setup alone | Worst path alone |
|---|---|---|---|---|
| wd_rvt (tracker) | 387,886 | 46,815 | +198.1 ps | learn flop through the T2 add to `rvt_core_elim_t2`, 32 levels |
| wd_lq | 298,230 | 34,543 | +210.2 ps | `sq_lq_fwd_rsp_e4` to the ordering unit's E4 registers (`e4_tag_q`), 38 levels |
| wd_sq | 198,990 | 24,341 | +301.0 ps | `eau_cb_probe_d4` to `cb_eau_probe_hit_d4` |
| wd_mhu | 185,581 | 22,508 | +174.1 ps | |
| wd_eau | 85,229 | 10,923 | +300.0 ps | `core_eau_dec_uop_d` to `eau_top_fed_tail_d`, 18 levels |
| wd_sc | 68,267 | 12,073 | +706.5 ps | |
| wd_dtlb | 55,639 | 7,685 | +770.6 ps | |
| wd_dc | 43,189 | 20,548 | +772.0 ps | |
| wd_regs | 10,308 | 1,376 | +1295.3 ps | |

The RAM macros in the joined netlist of `make synth` are listed below. It
contains no other macro instance.

| Array | Wrapper instances | Macro | Count |
|---|---|---|---|
| data-cache data, 4 banks of 1024 x 64 | `u_dc/g_bank[0..3].u_data` | fakeram_256x64 | 16 |
| data-cache tags, load ports 0 and 1 | `u_dc/g_ld[0..1].u_tag` | fakeram7_64x256 | 2 |
| data-cache tags, shared port | `u_dc/u_tag_sh` | fakeram7_64x256 | 1 |
| stack-cache data, 2 copies of 8 banks of 128 x 64 | `u_sc/u_data/g_copy[0..1].g_bank[0..7].u_ram` | fakeregfile_128x64 | 16 |

`make pnr` lays out the listed units one at a time with the stock OpenROAD
flow, from one `syn/config.mk` and one `syn/constraint.sdc`. A unit past
40,000 cells at full size is laid out at the reduced size that
`syn/config.mk` gives as build parameters of the unit, and `make synth` keeps
every unit at full size. `syn/layout_report.sh` reads each run's reports and
prints one row a unit. The reduced sizes set in `syn/config.mk` are listed
below with the layout runs so far. The tracker's reduced build also narrows
its own ports to two decode slots and three learn ports, so its layout
checks a narrower chain and learn select than the full size has. The stack
cache keeps 8 of its 32 sets (parameter `SETS`), with its data banks in the
platform's 64-row register file, and the data cache keeps 4 of its 8 ways
(parameter `WAYS`), with every RAM in the macro shape of the full size.

| Unit | Build parameters | Cells after synthesis | Result |
|---|---|---|---|
| wd_rvt | `TRACK_ALL_GPRS 0 NUM_CKPT 1 DECODE_SLOTS 2 LEARN_PORTS 3` | 29,491 | meets every layout target: 23,428 cells placed, 3,021.6 um2, 40.9 % utilization, 0 open nets, 0 DRC violations, WC setup +31.3 ps, WC hold +40.3 ps, BC setup +836.5 ps, BC hold +28.4 ps; detailed routing went from 7,372 violations after its first pass to 0 after its fifth; 10,708 s on 4 threads on a shared machine |
| wd_lq | `ENTRIES 8` | 50,195 | not finished: the second of two runs reached the end of clock-tree synthesis with no negative slack (setup +185.3 ps after placement) and was stopped there; the third was stopped in detailed routing |
| wd_sq | `ENTRIES 4 CB_DEPTH 1` | 27,657 | not finished: after clock-tree synthesis WC setup +307.6 ps and hold +23.5 ps; a later run was killed by the out-of-memory handler at 70 % of the second detailed-routing pass (4,983 violations left, 9.1 GB peak, 2 h 22 min of routing); the next was stopped at 10 % of the first detailed-routing pass after 30 minutes of it, and the last during synthesis, each to free the machine |
| wd_mhu | `MSHR_DEPTH 1 WB_DEPTH 2` | 33,009 | not run |
| wd_eau | `UTLB_DEPTH 4 EIQ_DEPTH 8 FED_DEPTH 8` | 30,516 | not run |
| wd_dtlb | `ENTRIES 24` | 29,996 | not run |
| wd_sc | `SETS 8` | 27,429 | not run |
| wd_dc | `WAYS 4` | 27,842 | not run |
| wd_regs | full size | 10,308 | routed before the SDC gained its minimum delays: setup +887 ps (WC), +1340 ps (BC), hold met, 0 DRC |

The reduced sizes were timed alone before placement with
`WD_REDUCED=1 syn/run.sh unit`: `wd_rvt` WC setup +301.8 ps, `wd_mhu`
+551.6 ps, `wd_eau` +342.1 ps, `wd_dtlb` +808.8 ps, `wd_sc` +859.9 ps and
`wd_dc` +750.5 ps, with hold met at WC
and BC.

## Known issues

Each line gives the issue and its reason. Tests listed in
`dv/tests/known_failures.txt` fail and are reported by `make test` without
failing it. It holds one test at present.

- `snoop_stress` with seed 12 hangs on build 000 (no tracking of all GPRs,
  no stack cache, no disambiguator) and is listed as a known failure
  (`snoop_stress+12@000`). A grant of exclusive data for the second line of
  a line-crossing load, the oldest uop, is never acknowledged, so the L2
  never snoops that line again. The load then issues about 50 times without
  a result, each invalidation of its first line replays it, and no uop
  commits for 5,000 cycles. Interface Specification section 7 and the
  Coherence document, section 1.2, require the acknowledgement in the cycle
  the line is installed. The seed passes on build 111. The cause is the
  fill pick of the miss-handling unit: each fill port takes the
  lowest-numbered waiting MSHR, and while snoops and writeback space hold
  fills back, the low entries keep the port and a grant in a high entry
  waits without bound. The full build has the same unbounded wait, though
  no hang has been seen there. A round-robin pick cleared the hang and
  passed the affected tests, but with it `recovery_positions` on build 100
  reached one of its recovery positions twice against the three it
  requires, so the change is not in the RTL yet.

- The whole block fails 2.5 ns before placement by 56.1 ps at the slow
  corner (`make synth`, TNS -249.8 ps over 15 endpoints). Three rounds of
  rework without a change at the ports took the recovery paths off the
  checkpoint row into flops (the ordered-start requests drop for a flush
  alone, the replay marks take the store resolution before its kill, the
  DTLB requests come from the E2 flops, the store data wake is sent in its
  squash cycle, and the non-cacheable finish is gated by the flush alone,
  since a granted non-cacheable load is never squashed by a recovery). They
  moved the block from -418.1 ps to -337.7 ps, -38.8 ps and now -56.1 ps,
  where two paths are left. The result valid bits drop for a recovery in
  their own cycle, a port-to-port path from `core_lsu_recover` that has
  40 % of the period between the port budgets. It passed with +25.4 ps on
  the earlier load-queue netlist and fails by 56.1 ps on this one. A fix is
  to compute, one cycle ahead, the kill of next cycle's registered results
  for each checkpoint row, so that the recovery only selects a bit. The
  other path, from the miss-handling unit's snoop slot through the
  invalidation compare into the ordering unit's far search (59 levels, -15.0
  ps), crosses two units and has no port budget between them. It needs the
  invalidation registered at the load queue or the far search split over
  two cycles, which changes replay timing and goes through the Interface
  Specification first. Neither change has been made.
- Only the tracker's reduced layout has finished, and it meets every layout
  target. The store queue's and the load queue's layouts have not finished
  (see the layout table), and `wd_mhu`, `wd_eau`, `wd_dtlb`, `wd_sc` and
  `wd_dc` have reduced sizes but no layout run. A layout of about 25,000
  cells takes about 3 hours and 8 GB on this shared machine, most of it in
  detailed routing.
- The tracker's reduced layout build narrows its ports (two decode slots,
  three learn ports) besides sp and s0 tracking and one checkpoint, because
  no entry count brings it under 40,000 cells. The in-group chain and the
  learn select it lays out are narrower than at full size. The miss-handling
  unit's reduced build has one MSHR, so the selects across MSHRs are not laid
  out.
- The load queue at its smallest size (8 entries, parameter `ENTRIES`) is
  50,195 cells, above 40,000, and its layout runs use that size.
- At 4 ways the data cache's tag macros keep their full width with the
  unused columns tied off, so its layout places the full tag RAM.
- The data cache's way count became a parameter, and its full-size netlist
  from `syn/run.sh unit` has 43,189 cells against 43,064 before, with the
  same flops and macros. A Yosys equivalence check of the full size against
  the earlier RTL did not finish in 20 minutes, so the full size rests on
  the passing tests and an exhaustive comparison of the new pseudo-LRU
  functions with the old ones. The stack cache's set-count parameter was
  proved equivalent at full size by Yosys.
- `wd_regs` was laid out before the SDC gained its minimum delays (setup
  slack +887 ps slow and +1340 ps fast, hold met, 0 DRC) and has not been
  laid out again.
- The gate-level reset check has not run on the latest load-queue netlist,
  whose synthesis had not finished, nor on the reduced sizes other than the
  stack cache and the data cache. The joined block netlist has no gate-level
  check, because Icarus Verilog passed 14 GB building it.
- The top-level test on a netlist has not run with the `wd_sq`, `wd_rvt` and
  `wd_lq` netlists. The `wd_sq` build needs about 8 GB, because Verilator
  holds about 4.9 GB through the C++ compile, and it was stopped twice when
  free memory fell under 3 GB beside two layouts. The `wd_regs`, `wd_dc`,
  `wd_dtlb` and `wd_eau` passes are on netlists of RTL before the kill-path
  rework. `early_stack_d6` stores only multiples of 8, so on its own it
  cannot see a stack-cache data bit 0 to 2 stuck at 0. With the PDK's
  Verilog cell models in Verilator the stack-cache netlist raised its
  snoop-response valid one cycle early, and the cause was not isolated; the
  check uses cells built from the Liberty files.
- Sizes below the defaults are built only for layout. They pass lint and
  synthesis, but `make test` runs none of them, because the testbench and
  the block checker assume the default sizes. Two probes outside the suite
  put a reduced unit into a copy of the full block: the stack cache at 8
  sets passed 12 stack-cache tests, and the data cache at 4 ways passed 23
  tests, with the block checker's way loop cut to 4 in that copy.
- A claimed load waiting in the early-issue queue counts as performed from
  its claim, so an invalidation before its read marks it and it may be
  replayed when it did not need to be. No loop was seen.
- A load squashed in a cycle still makes that cycle's cache, DTLB and
  forwarding requests, so it can start a page walk or move a line to the
  other cache. About 4 to 6 walks a run of the recovery tests start within 2
  cycles after a recovery for a page that only squashed loads wanted. This
  costs performance only. The one-cycle settled report to the MHU for such a
  read relies on the caches presenting a load miss exactly one cycle after
  the E3 request, which the data-cache and stack-cache checkers assert.
- `atomic_l2_error` checks AMOs, LR and SC failed by the L2, but an LR fetches
  its line with GetM, so an SC meets an L2 error only after a snoop
  downgrade, which the test forces.
- `sustained_throughput` uses one fixed stimulus. Its store-queue use peaks at
  23 of 28 entries, so the disambiguator overflow rule of the Interface
  Specification is not reached in that test. `fed_overflow_rule` reaches it.
- The core model counts an LR as a store when it checks the claim rules, and
  the block claims a load of the word of an older LR still in flight. The
  claim conditions of the Interface Specification (section 5.2) name stores
  only, so it is not settled which one is right. The `killmeet` tests give
  the loads after an LR or SC a late base, so that they are not claimed.
- The `killmeet` tests do not check the first cycle in which a store
  resolution's replay is shown, because the Interface Specification gives
  no cycle for the resolution event relative to the store's issue. They
  check that the oldest overlapping younger load is shown first, stays shown
  and never commits with its old data.
- No test raises a flush in the cycle of a start grant. The Interface
  Specification (section 3.6) forbids a flush after the grant but does not
  say whether the grant cycle counts.
- The Interface Specification does not yet settle: the reservation address
  of an LR when two virtual lines map to one physical line (the model keeps
  it by virtual line), whether elimination of a jalr link removes only the
  rd write, the bounds of the sfence.vma hold-off at its first and last
  cycles, address bits 63 to 44 in Bare mode and satp modes other than Bare,
  Sv39 and Sv48, a non-cacheable load that is misaligned within a line, the
  earliest walk response, a writeback after its uop commits, when
  `core_lsu_sys` may change relative to a flush, and how snoops see a
  misaligned store that crosses a line. No test checks that a non-cacheable
  load that crosses a line raises a load access fault.
- The review of the architecture changes made after the plan review (Design
  Review, section 3) found three cases that followed from the documents as
  written (C2, C3, C5). The RTL already behaved as the fixes state, and the
  documents were corrected. C5 is tested by `killmeet_start_recover`, C2 by
  `review_walk_end_load` and `review_walk_end_store`, and C3 by
  `review_ninth_cross`.
- Two review rows are covered only in part. For S2, `amo_after_store` checks
  an amoadd on the address of an older buffered store, but no test builds the
  first form (an `amoswap.w.rl` releasing a lock while an older store to
  another address waits in the commit buffer), and the core model has no
  aq or rl ordering to check it by. For C4, no named test puts an L2 error
  or a snoop on the MSHR of a squashed load, or a forwarding answer with
  `wait_data` to one.
- `review_ninth_cross` finds the E4 of the crossing load's second part from
  the last cycle its load port was not ready before the second line's GetS,
  so its count of reached cases rests on that reading of the port.
- `counter_clear_event` checks `DROP_FAULT` and `DROP_NONCACHE` only as sums
  with `DROP_UTLB_MISS`, because the Interface Specification does not say
  whether the micro-TLB keeps a translation that faults or a non-cacheable
  one. In builds without the disambiguator it takes a load dropped behind a
  store in flight to count in `DROP_UNRESOLVED` (claim condition 7), which
  the specification implies by the order of the conditions but does not
  state.
- `make coverage` needs `TEST_TIMEOUT` above its 300 s default on a loaded
  machine: `programs` ran past it once while the machine's load average was
  above 20.
- Tracker soundness and the disambiguator proof are bounded: depths 7 (one
  uop a group) and 8 (two uops a group, 4 tags) for the tracker, and 8 for
  the disambiguator. At depth 8 the two-uop proof does not reach a recovery
  at D+7 of its branch. k-induction fails for both without further
  invariants, which are not written for the tracker. For the disambiguator
  they were written, but no solver finished the induction step within 4
  minutes.
- Rows M10, M12 and M17 of the mutant table carry an identifier renamed to a
  unit parameter (`ENTRY_W`, `ENTRIES`), with the same line and fault as
  drawn.
- Claim condition 9 of the Interface Specification (section 5.2) is read as
  a state of the D+4 cycle, so a younger store that overflows the
  disambiguator also drops an older load claimed in that cycle. The RTL and
  `fed_overflow_rule` agree on it, but the section does not say so.
- `make model` ran its largest configuration in 281 s of its 300 s limit on
  a loaded machine, so it may time out under load.
- The core model dates when the load queue saw a snoop invalidation from the
  first replay of a load of that line, skipping loads that an older
  overlapping store could replay. A store-load replay that the model cannot
  attribute to a store could still date an invalidation too early.
- `make regress` has run on the current RTL for the full build and the
  tracker unit testbench only, where every seed passed. Build 000 stopped
  after 3 seeds and the other six builds have not run, because a build takes
  about 10,500 CPU s.
- The tracker unit testbench gives no verdict line for a run stopped by an
  assertion, so a seed that fails that way cannot be listed in the suite.
- The second agent of the L2 model writes data only into doublewords the
  programs never store, and reads only into registers that are dead, so
  that the traces stay valid.
- `make elab` does not find an undriven variable, because the slang frontend
  drives it with a constant x. `make lint` finds it instead (Verilator
  `UNDRIVEN`). A latch fails `make elab` as a logic loop rather than as a
  latch cell, since the frontend builds a latch as mux feedback.
- Each elaboration in `make elab` holds near 5 GB, so at most three run at
  once.

===========================
Wodonga-LSU Verification
===========================

1. Environment
==============

The block is verified by a self-checking SystemVerilog testbench under
Verilator, by SymbiYosys proofs of three properties at reduced sizes, by
one-line RTL mutants, and by line, branch and cover-point coverage of the
suite. Expected values come from the transaction-level reference model, which
is written from the Interface Specification, and from the commit logs of the
test programs.

The top-level testbench (``wd_tb_top``) drives the decode, issue, writeback,
commit and flush ports from a core model, answers the L2 channels from an L2
model with a second agent that snoops, and answers walks from a page-walk
model. The tracker also has a unit testbench of its own. Checker modules are
bound into every unit by ``wd_binds``. They carry the concurrent assertions of
handshakes, queues and invariants, and the cover points of section 2.2.

The make targets below make up the verification. Each target fails when any
check in it fails or cannot run. CI runs ``lint``, ``elab``, ``test`` and
``mutants-gate``. ``coverage``, ``formal`` and the full ``mutants`` run are
not yet in CI, for the reasons given in the README's known issues.

================  ============================================================
Target            Content
================  ============================================================
``lint``          Verilator ``-Wall`` and slang on the eight builds
``elab``          Yosys structural checks on the eight builds
``test``          tracker unit testbench and the top-level suite on the eight
                  builds
``mutants-gate``  the mutants of the tracker and checkpoint units (section 5)
``coverage``      line, branch and cover-point coverage of the suite
                  (section 4)
``formal``        the three proofs of section 3
``mutants``       the 30 mutants of section 5
``regress``       random tests and the tracker unit testbench over 200 seeds
================  ============================================================

The eight builds are the combinations of ``TRACK_ALL_GPRS``, ``STACK_CACHE``
and ``FED``. Every build runs the whole top-level suite. A test whose subject
is absent from a build checks the rule that the build follows instead, and
prints its resolution figures without a pass mark.

2. Test plan
============

2.1 Tests
---------

The suite of the top-level testbench is listed below. Every test checks every
load result and store effect against the reference model, and the bound
assertions are enabled in every run.

=================================  ===========================================
Test                               Stimulus
=================================  ===========================================
``programs``                       commit logs of the test programs
``programs_measure``               the same, with resolution and claim rates
``random_stream``                  random programs, busy ports
``random_quiet``                   random programs, idle ports
``csrrw_sp_trap``                  csrrw sp, addi sp and an sp load in one
                                   group, writeback in the flush cycle
``recover_sp_unknown``             recovery to a checkpoint with sp PENDING on
                                   a squashed producer
``four_sp_updates``                four dependent sp updates in one group
``reset_traffic``                  reset under traffic, access in the first
                                   cycle after reset
``early_stack_d6``                 every early stack-cache hit checked at D+6
``snoop_stress``                   snoops in most cycles during migrations
``sfence_remap``                   PTE store, sfence.vma, then the new mapping
``l2_error_fill``                  L2 errors on early, back-end and commit
                                   buffer fills
``fed_overflow_recover``           disambiguator overflow with a mispredict
``snoop_burst``                    snoop bursts to M lines with PutM in flight
``throughput``                     same-cycle early and back-end traffic
``lrsc_migration``                 LR, migrations of the line, then SC
``amo_after_store``                AMO behind a store in the commit buffer
``amo_start_grant``                ordered start with interrupts before grant
``evict_then_miss``                miss behind the eviction of its line
``forward_bytes``                  byte forwarding from several stores
``misaligned_cross``               line- and page-crossing accesses
``page_faults``                    page and access faults with tval
``store_load_replay``              store-load order violation
``snoop_replay``                   invalidation of a performed load
``early_over_misaligned_store``    early load over a line-crossing store
``dcache_hit_latency``             four-cycle data-cache hits
``snoop_migrating_early``          invalidation between an early read and
                                   commit during a migration
``lq_order_four``                  four performed loads of one line, an
                                   invalidation, one or two commits a cycle
``lq_order_eight``                 the same with eight loads
``upgrade_race``                   invalidation racing a GetM with the S hint,
                                   the GetM held at the L2 until it is answered
``p2_upgrade_victim``              counterexample P2 of the coherence
                                   specification
``p3_store_victim``                counterexample P3
``p6_downgrade_putm``              counterexample P6
``migration_progress``             sp and non-sp accesses to one line
                                   alternating, bound on cycles checked
``wrong_side_snoops``              wrong-side accesses under snoops and
                                   second-agent writes
``snoop_migrating_claimed``        invalidation between a claimed early read
                                   and commit during a migration
``forward_window``                 every store and load placement in a 16-byte
                                   window, one and two stores, data early and
                                   late
``tlb_regimes``                    Sv39 and Sv48, four page sizes, global
                                   pages, satp writes, PPN beyond PALEN
``sfence_forms``                   the four forms of sfence.vma
``page_fault_kinds``               each page-fault cause with its tval
``amo_misaligned``                 misaligned AMO, LR and SC
``nc_errors``                      non-cacheable accesses with L2 errors
``replay_stale_base``              eliminated and claimed uses of a load that
                                   passed an overlapping store, then replay
``va_canonical``                   non-canonical virtual addresses
``sustained_throughput``           2,000 cycles offering the full mix
=================================  ===========================================

The core model checks that a replay never names a load already committed.
The check was seen to fire in ``lq_order_four`` and ``lq_order_eight`` on a
copy of the RTL in which the replay port ignored the loads committed in its
own cycle, together with the load-queue checker's
``replay_performed_load``.

2.2 Cover points
----------------

The cover points below are cover properties in the bound checkers. Each must
be hit at least once over the suite, and ``make coverage`` prints the hit count
of every point from the coverage database.

====================  ========================================================
Group                 Points
====================  ========================================================
Queue full, drained   load queue, store queue, commit buffer, early-issue
                      queue, disambiguator, MSHRs, writeback buffer
Resolution            early, base UNKNOWN, base PENDING, untracked base
Claim and drop        claim, and a drop for each of the ten drop causes
Replay                invalidation of a performed load, store-order
                      violation, hit in flight, E3 wait, two replays held,
                      replay sent to the core
Snoop                 invalidation and downgrade against each MSHR phase
                      (lookup, probe, request, wait, beat, fill, filling,
                      hold), a migration buffer and each writeback buffer
                      phase (pending, sending, waiting for acknowledgement),
                      snoop held not ready
Migration             data cache to stack cache, stack cache to data cache,
                      migration of an M line
Recovery              sp, gp, tp and s0 each KNOWN, PENDING and UNKNOWN in the
                      checkpoint read at recovery
Fault                 load page, load access, load misaligned, store page,
                      store access, store misaligned, bus-error interrupt,
                      L2 error response
====================  ========================================================

The unit checkers add further points (``c_claim_port``, ``c_claim_eiq``,
``c_dc_offer``, ``c_overlap_seen``, ``c_high_part``, ``cover_full``,
``cover_replay``, ``cover_dual_backend``, ``cover_dual_early``), which are
reported with the same rule.

2.3 Seed regression
-------------------

``make regress`` builds the full build once and runs ``random_stream``,
``random_quiet`` and the tracker unit testbench in both tracking builds on
seeds 1 to 200 each, three runs at a time, with every bound checker on. A
run passes when it prints its pass verdict and no assertion fails. The first
complete run gave the results below.

==========================  ======  ======  ============================================
Run                         Passed  Failed  Failing seeds
==========================  ======  ======  ============================================
``random_stream``           194     6       29, 48, 86, 107, 110, 128
``random_quiet``            193     7       20, 38, 44, 95, 99, 120, 129
unit testbench, full        162     38      5, 9, 11, 26, 27, 33, 36, 42, 45, 47, 48,
                                            51, 53, 64, 67, 69, 73, 76, 82, 85, 94, 104,
                                            109, 110, 115, 119, 121, 136, 139, 141, 143,
                                            144, 179, 183, 191, 194, 195, 196
unit testbench, reduced     176     24      8, 10, 18, 20, 33, 44, 52, 55, 73, 74, 77,
                                            81, 82, 84, 115, 117, 118, 120, 142, 149,
                                            175, 181, 188, 192
==========================  ======  ======  ============================================

Every failing top-level seed stops at the testbench check that a claimed
load does not cross a line. In seed 29 of ``random_stream``, the one traced,
sp was last written by a load that the load queue had already marked for
replay, and the claimed load was decoded while that replay was shown. The
block formed its address from the stale sp, as section 4.4 of the Interface
Specification allows, and that address does not cross a line. The check
takes the address from the commit log, so these failures are thought to be
in the testbench. That has not been confirmed by a run with the check
changed. The failing top-level seeds are run by ``make test`` as
``random_stream+29`` and so on, listed in ``dv/tests/seeds.txt``.

In 35 of the failing unit seeds with full tracking and in all 24 with
reduced tracking, the assertion ``assert_learn_applied`` of
``wd_rvt_checker`` fires during the random tests: two cycles after a learn
that was not squashed, a register is still PENDING on its tag. In the other
3 seeds the unit testbench reports, in the fourth cycle of a test, an
elimination that its model does not expect. Neither has been analysed. The
unit seeds are not in the suite, because the unit script gives no verdict
line for a run stopped by an assertion.

3. Formal proofs
================

Each proof is a SymbiYosys harness around the unit at reduced size, with free
inputs legalized by the harness. Each property is written as one expression,
and the same property is a concurrent assertion in the bound checker of the
unit, so it also runs in every simulation. The proofs and their sizes are
listed below.

============  =========================  ======================  =====  ======================
Proof         Property                   Reduced size            Depth  SVA in
============  =========================  ======================  =====  ======================
tracker       a register marked KNOWN    sp and s0 tracked, one  7      ``wd_rvt_checker``
              equals the in-order        uop a group, 4-bit
              shadow register file       values, 8 tags, 2
                                         checkpoints
fed           no load is cleared past    at most 4 stores in     8      ``wd_eau_checker``,
              an older store that is     flight, one load a             ``wd_fed_checker``
              unresolved or overlaps it  group, two lines
exclusivity   no line is valid in both   two lines, one-line     22     ``wd_lsu_checker``,
              caches                     caches, full MSHR and          ``wd_mhu_checker``
                                         writeback counts
============  =========================  ======================  =====  ======================

All three are bounded proofs from reset. ``make formal`` runs the tracker
task ``ci``, the disambiguator task ``short`` and the exclusivity task
``prove`` side by side, with a limit of 900 s on each, and fails on a failed, undecided or
timed-out task. The disambiguator proof passes in 51 s (``make formal``, run
alone).

The tracker depth is a reset cycle and six cycles of traffic, which covers a
producer, a branch that checkpoints it, the producer's learn and a recovery to
the branch, with the learn in any of those cycles. Version wrap, ROB tag reuse
and two live checkpoints need longer runs, which are the deeper tasks kept
outside CI.

The disambiguator depth reaches a load checked at D+4 behind stores decoded
in the cycles before it, but not a wrap of the 32-entry ring, so an overlap
that needs the ring to wrap is not covered by the proof. A PDR run of the same
harness did not decide within 15 minutes, so the proof stays bounded.

The exclusivity depth is set by the first migration. From reset a line must
first be filled from the L2 before it can move, and no migration is reached
within 18 cycles. Both caches holding lines at once is first reached at cycle
14. At depth 22 the proof did not finish within the 900 s limit on a loaded
machine (cycle 19 was reached after 930 s), so ``make formal`` does not yet
pass. A shorter proof needs a warm start, in which both caches leave reset
holding any exclusive placement of the two lines, so that a migration starts
within a few cycles.

4. Code coverage
================

4.1 Method
----------

The test builds are compiled with Verilator line coverage and user coverage,
so ``make test`` and ``make coverage`` share one build of each combination.
``make coverage`` runs every test of the suite once more with its own coverage
file, and merges the files of all tests and all eight builds. A line is a
source line of ``rtl/`` that holds a statement, and it is covered when any
instance executed it. A branch is one arm of an ``if``, ``else`` or ``case``
item. Both are counted per unit (one directory of ``rtl/``), and every unit
must reach 90 % of its lines and 90 % of its branches.

An exclusion is allowed only for code that cannot be reached, and each one is
listed in ``dv/coverage/exclusions.tsv`` with its reason. The tracker unit
testbench is not instrumented, so its runs do not count.

4.2 Results
-----------

No complete run of ``make coverage`` over the eight builds has been made yet.
The figures below come from the 27 tests of the full build alone, run with
the test binary of ``make test`` and counted by the functions of
``make coverage``. The reduced builds would add the untracked-base and
no-disambiguator paths. Units below 90 % are marked.

========  =============  ========  ============  ========
Unit      Lines          %         Branches      %
========  =============  ========  ============  ========
ckpt      25 / 25        100.0     4 / 4         100.0
common    4 / 4          100.0     0 / 0         none
dc        253 / 271      93.4      36 / 50       72.0 (below)
dtlb      127 / 129      98.4      21 / 23       91.3
eau       302 / 308      98.1      19 / 22       86.4 (below)
fed       75 / 75        100.0     8 / 8         100.0
lq        417 / 420      99.3      43 / 46       93.5
mhu       301 / 304      99.0      25 / 28       89.3 (below)
regs      31 / 33        93.9      9 / 10        90.0
rvt       296 / 312      94.9      38 / 53       71.7 (below)
sc        92 / 92        100.0     7 / 7         100.0
sq        353 / 370      95.4      44 / 51       86.3 (below)
top       15 / 15        100.0     0 / 0         none
========  =============  ========  ============  ========

The largest holes and the stimulus that would reach them are listed below.

===============================  ==========================  ===========================
File                             Lines                       Stimulus
===============================  ==========================  ===========================
``rtl/dc/wd_dc_amo.sv``          93-100, 106, 179, 269       AMO xor, and, or, min, max,
                                                             minu and maxu, each on a
                                                             held line
``rtl/rvt/wd_rvt_lvt.sv``        46-50, 56-59                full flush and recovery
                                                             that restore gp, tp and s0
``rtl/rvt/wd_rvt.sv``            158, 537-547                loads on an untracked base
                                                             (reduced tracking build)
``rtl/sq/wd_sq_atomic.sv``       136, 204-208, 250           AMO and SC failure paths
``rtl/mhu/wd_mhu_mshr.sv``       396-398                     every arm of grant_state 
``rtl/sq/wd_cb.sv``              350-355                     commit-buffer merge cases
``rtl/eau/wd_eau_utlb.sv``       246-250                     micro-TLB refill corner
===============================  ==========================  ===========================

4.3 Cover point counts
----------------------

In the same run 20 cover points were never hit. They are listed below. The
queue points of that run were merged across the five queues (a full count of
26,955 and a drain count of 16,199), which the present checker keeps apart.

==========================================  ======================================
Never hit                                   Stimulus
==========================================  ======================================
``c_load_misaligned``,                      misaligned AMO, LR and SC
``c_store_misaligned``
``c_res_untracked``                         reduced tracking build
``c_drop_noncache``                         early load to non-cacheable memory
``c_drop_disabled``                         early issue disabled by register write
``c_recover_{sp,gp,tp,s0}_unknown``         branch decoded after reset before the
                                            base is written, then recovery to it
``c_recover_{gp,tp}_pending``               gp or tp written by a load, then a
                                            recovery to a branch behind it
``c_{inv,down}_beat``                       snoop during grant beats (the L2 does
                                            not snoop between grant and
                                            acknowledgement, so likely unreachable)
``c_{inv,down}_filling``                    snoop while a fill is written
``c_{inv,down}_pending``,                   snoop of a line waiting in the
``c_{inv,down}_sending``,                   writeback buffer
``c_down_wait_ack``
==========================================  ======================================

Every other point was hit, among them every replay cause, both migration
directions, migration of an M line, a full MSHR file and writeback buffer, and
all other drop and fault kinds.

5. Mutants
==========

The 30 rows of ``dv/mutants/table.tsv`` were drawn with shuf across the units
before any run, half of them in control logic. Each row holds the file, the
line, the fault operator, the old and new text and the tests that must catch
it. ``make mutants`` applies every row to a copy of the tree and runs its tests
there, one at a time, until one of them kills the mutant.

A row finds its line by the old text, so it follows the line when other edits
move it. When the text occurs more than once in the file, the line is mapped
from the file as it was when the row was drawn. A mutant is killed by a test
failure, the testbench cycle watchdog or a failed assertion. A build error or
a wall-clock time-out kills nothing. A row whose line is gone, or whose mutant
does not build, leaves the table. At most two survivors may be waived, each
with its reason in ``dv/mutants/waivers.tsv``.

No complete run of the 30 rows has been made yet, so no kill count is given.
The rows run so far are listed below (``make mutants`` with the rows named).

=====  =====  ===========================  =========  ========================
Row    Unit   Line                         Verdict    Caught by
=====  =====  ===========================  =========  ========================
M05    ckpt   ``rtl/ckpt/wd_ckpt.sv:60``   killed     tracker unit testbench
M06    ckpt   ``rtl/ckpt/wd_ckpt.sv:39``   killed     ``r1_wrong_path_result``
M13    lq     ``rtl/lq/wd_lq.sv:111``      survived   none of its six tests
=====  =====  ===========================  =========  ========================

Row M13 turns the load-queue kill on a recovery or a full flush into a kill on
both at once, and that signal only blocks allocation in the kill cycle. The
mutant also survived ``fed_overflow_recover``, ``recover_sp_unknown`` and
``random_stream``, run by hand on a mutated copy. It needs a test in which a
decode group with loads is accepted in the cycle of a recovery or a full
flush, or, if the interface rules out that case, an equivalence proof.

6. CI time
==========

Lint runs the eight builds side by side with one job for each core, and
elaboration runs at most four at once. Test builds run ``nproc / 2`` at a
time with two compile jobs each, and every build goes through a compiler
cache (ccache). The proofs and the mutants run side by side at the end.

The time of a complete ``make ci`` with these stages has not been measured
yet.

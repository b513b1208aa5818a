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
check in it fails or cannot run. CI runs ``lint``, ``elab``, ``test``,
``formal`` and ``mutants-gate``. ``coverage`` and the full ``mutants`` run
are not yet in CI, for the reasons given in the README's known issues.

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
``upgrade_race``                   invalidation racing a GetM with the S hint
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
``recovery_branch_commits``        a mispredicted branch that commits in its
                                   recovery cycle, with younger claimed loads
                                   in the EIQ whose tags wrap past zero
=================================  ===========================================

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

3. Formal proofs
================

Each proof is a SymbiYosys harness around the unit at reduced size, with free
inputs legalized by the harness. Each property is written as one expression,
and the same property is a concurrent assertion in the bound checker of the
unit, so it also runs in every simulation. The proofs, their sizes and their
method are listed below.

============  =========================  ======================  ===============  ======================
Proof         Property                   Reduced size            Method           SVA in
============  =========================  ======================  ===============  ======================
tracker       a register marked KNOWN    sp and s0 tracked, one  bounded, depth   ``wd_rvt_checker``
              equals the in-order        uop a group, 4-bit      7 (abc bmc3)
              shadow register file       values, 8 tags, 2
                                         checkpoints
fed           no load is cleared past    at most 4 stores in     bounded, depth   ``wd_eau_checker``,
              an older store that is     flight, one load a      8 (abc bmc3)     ``wd_fed_checker``
              unresolved or overlaps it  group, two lines
exclusivity   no line is valid in both   two lines, one-line     unbounded,       ``wd_lsu_checker``,
              caches                     caches, 2 MSHRs, 4      k-induction at   ``wd_mhu_checker``
                                         writeback entries       depth 2
                                                                 (smtbmc
                                                                 boolector)
============  =========================  ======================  ===============  ======================

``make formal`` runs the tracker task ``ci``, the disambiguator task
``short`` and the exclusivity tasks ``prove`` and ``reach`` side by side,
longest first, with as many at once as the machine has cores
(``FORMAL_JOBS``, default the output of ``nproc``). All of them share one
limit of 600 s (``FORMAL_TIMEOUT``). A task that fails, ends undecided, runs
past the limit or cannot start before it fails the target, and the script
names it and exits non-zero. The times measured by ``make formal`` are given
below, on a machine that other jobs kept at a load of about 25 on its 8 cores,
with ``FORMAL_JOBS=3``.

===========================  ==========  ======
Task                         Result      Time
===========================  ==========  ======
tracker ``ci``               pass        178 s
fed ``short``                pass        85 s
exclusivity ``prove``        pass        10 s
exclusivity ``reach``        pass        170 s
whole target                 pass        181 s
===========================  ==========  ======

3.1 Exclusivity
---------------

The harness surrounds the MHU with two one-line caches and an L2 that keeps
the rules of the Coherence Specification. Two lines are in play, so every
fill of the other line evicts. Each cache answers its coherence port a cycle
after taking a request and takes a fill only in a cycle without one, and the
stack cache installs a fill a cycle after taking it. Misses come from one
data-cache port and one stack-cache port, and a side may miss on a line it
holds in S to upgrade it. The first-waiter reports are free inputs, so an
installed line may be released in any cycle after its install. Line data,
non-cacheable accesses, commit-buffer writes and L2 errors are left out.

The MHU sizes are package constants, so the proof reads the two packages
through the substitutions in ``dv/formal/exclusivity/sizes.sed``. Line
addresses keep one bit, the MHU gets two MSHRs and four writeback entries,
and the load-queue index and L2 id are narrowed to match. The harness stops
elaboration if the sizes do not match. With two lines in play the reduced
counts are never the limit. A line has at most one MSHR, and allocation takes the lowest
free one, so only two are ever busy. A line has at most one eviction waiting
for its acknowledgement, since its request is held until then and the other
cache cannot hold it, and each fill port reserves one more entry, so at most
four writeback entries are in use. A run at the full sizes (smtbmc yices)
passed the base case, but the solver did not finish the first induction step
within nine minutes.

The assertion is that no line is valid in both caches in any cycle after
reset. Task ``prove`` proves it without a bound by k-induction. The helper
invariants below make it inductive at depth 2, that is, every state that
meets all of them leads only to states that meet them again. Each is asserted
as well, so each is proved to hold from reset.

====================================  ====================================================
Invariant                             Content
====================================  ====================================================
two lines                             a busy MSHR holds one of the two harness lines
one MSHR a line                       no two busy MSHRs hold the same line
other side clear                      once its lookup of the other cache is taken, and
                                      until it is freed, an MSHR's line is not valid in
                                      the other cache
fill ports                            an MSHR is in ``MS_FILLING`` exactly when it owns
                                      the fill port of its side
requests out                          the L2 holds a request of an MSHR exactly when the
                                      MSHR waits for its grant, for the same line, and a
                                      second grant beat goes to an MSHR in ``MS_BEAT``
request held                          a request offered and not taken belongs to an MSHR
                                      in ``MS_REQUEST``
stack-cache fill                      a fill taken by the stack cache is the one that
                                      the MHU's fill port holds, for the same MSHR and line
coherence answers                     at most one answer is in flight at each cache, and
                                      an answer for an MSHR finds it waiting for a
                                      migration lookup or for its own-side lookup
====================================  ====================================================

The helper invariants read the MHU by hierarchical reference. One MSHR a
line is also an assertion of ``wd_mhu_checker`` (``a_one_mshr_a_line``), so it
runs in simulation, and the others name harness state. Task ``reach`` covers a
migration from the data cache to the stack cache (step 18), both caches full
(step 13) and a snoop answered with data (step 17), which shows that the proof
is not vacuous. No warm start is needed, because the proof has no bound. With the
allocation changed to skip the lookup of the other cache, on a copy of the
MSHR file, the induction fails.

The proof passes with boolector, bitwuzla and yices alike. It runs on
boolector because yices reports a failure of the tracker proof at step 4
(``smtbmc yices``, bounded to depth 5) that does not replay: Yosys ``sim`` of
its witness gives sp the shadow's value, and boolector proves the same run.

3.2 Bounded proofs
------------------

The tracker depth is a reset cycle and six cycles of traffic, which covers a
producer, a branch that checkpoints it, the producer's learn and a recovery to
the branch, with the learn in any of those cycles. Version wrap, ROB tag reuse
and two live checkpoints need longer runs, which are the deeper tasks kept
outside CI. k-induction of task ``ci`` (smtbmc boolector, depth 7) fails in
the step: a state with LVT and checkpoint contents that the shadow does not
describe breaks soundness. Making it inductive needs invariants that tie each
PENDING register's tag and delta, each checkpoint row and each learn in flight
to the shadow, and these are not written.

The disambiguator depth reaches a load checked at D+4 behind stores decoded
in the cycles before it, but not a wrap of the 32-entry ring, so an overlap
that needs the ring to wrap is not covered by the proof. A PDR run of the same
harness did not decide within 15 minutes. k-induction of task ``short``
(smtbmc yices, depth 8) fails in the step, because the ring may hold entries that no
shadow store describes. With invariants that tie each shadow store to its
ring entry (pointers, store-queue index, resolution, byte counts and spans)
and each load in flight to its older stores, the base case passed at depth 3,
but none of yices, boolector and bitwuzla finished the induction step within
4 minutes (yices within 10), so the proof stays bounded and those invariants
are not part of the harness.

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
yet. Single steps were timed by hand with ``/usr/bin/time`` on a machine that
other jobs kept at a load of about 25 on its 8 cores, so only CPU time (user
plus system) is comparable. The results are listed below.

=========================================  ==========  ===========
Step                                       CPU time    Peak memory
=========================================  ==========  ===========
test build of combo 000 (``-j 2``)         490 s       1.4 GB
the same with ``--output-groups 0``        749 s       0.6 GB
``random_stream`` on combo 000             8.9 s       21 MB
``programs`` on combo 000                  42 s        29 MB
=========================================  ==========  ===========

With ``-j 2`` Verilator joins the generated files into two large units for
each of the fast and slow parts. Without joining, the build needs less memory
for each compile process but half again as much CPU time, so the test builds
keep the default. A rebuild after a one-line RTL change with a warm compiler
cache has not been timed.

In ``make elab`` the design is flattened by the slang frontend, so ``check``
and ``scc`` work on one module. The elaboration of combo 111 is listed below,
before and after processes were lowered once without constant folding
(``read_slang --no-proc`` and ``proc -noopt``). Both pass.

======================  ==========  ===========  ===================
Elaboration of 111      CPU time    Peak memory  ``check`` pass
======================  ==========  ===========  ===================
before                  606 s       3.0 GB       433 s
after                   532 s       3.0 GB       410 s
======================  ==========  ===========  ===================

The ``check`` pass, which looks for loops, undriven and multiply driven nets
in the one flat module, takes about three quarters of the CPU time and has
not been made cheaper.

The Yosys script of ``make elab`` was also run on a small two-module design
with planted faults. A combinational loop across the two modules and a net
with two drivers failed it. A latch failed it as a logic loop, not as a latch
cell. An undriven variable feeding a submodule input passed, because the slang
frontend drives an undriven variable with a constant x. That fault is found by
``make lint`` instead, where Verilator ``-Wall`` stops on ``UNDRIVEN``.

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

Loads of doublewords that the second agent writes are checked against the
values legal in their commit cycle. Around a write that took the line
through an answer of this L1, the old and the new value are both legal for a
cycle or two. A load reads each line once, so a load that reads two
doublewords of one line must return values that the line held together in
the L2's order of writes, and the reference model checks the whole load
against one such choice. The two parts of a load that crosses a line are
read apart and judged apart.

The 25 tests whose runs on build 111 had the second agent write doublewords
were run with this check on builds 111 and 000: ``kill_sc_fill_snoops``,
``killmeet_claim_snoop``, ``lq_order_eight``, ``lq_order_four``,
``lrsc_progress``, ``p3_store_victim``, ``programs``, ``random_squash``,
``random_stream``, ``random_system``, ``recovery_full_queues``,
``reset_traffic``, ``review_ninth_cross``, ``review_squash_pregrant``,
``snoop_burst``, ``snoop_burst_offer``, ``snoop_migrating_claimed``,
``snoop_migrating_early``, ``snoop_replay``, ``snoop_stress``,
``snoop_stress_offer``, ``spec_cross_store_snoop``, ``upgrade_race``,
``wb_snoops`` and ``wrong_side_snoops``. All passed except the two
``_offer`` tests, which fail on their snoop wait as listed in the known
issues. How many of the checked loads read two doublewords of one line while
two values were legal was not counted.

A run of the tracker unit testbench that a failed assertion or its global
watchdog stops ends through its final block, which prints a failing verdict
line for the test that was running (``TEST full:<test> FAIL stopped in cycle
<n> by a failed assertion``) and exits non-zero. Such a run can therefore be
listed by name like any other failing test.
This was checked on a copy of the tracker checker in the build folder, a
deliberate test bug, in which ``assert_kill_one_kind`` was changed to fail on
every recovery. In both tracking builds the run printed five passing tests,
then ``TEST r1_wrong_path_result FAIL stopped in cycle 12 by a failed
assertion``, and exited with status 1, so ``dv/unit/rvt/run.sh`` reported the
test by name and failed.

The make targets below make up the verification. Each target fails when any
check in it fails or cannot run. CI runs ``lint``, ``elab``, ``test``,
``coverage``, ``formal`` and ``mutants``.

================  ============================================================
Target            Content
================  ============================================================
``lint``          Verilator ``-Wall`` and slang on the eight builds
``elab``          Yosys structural checks on the eight builds
``test``          tracker unit testbench and the top-level suite on the eight
                  builds
``coverage``      line, branch and cover-point coverage of 62 tests of the
                  suite (section 4)
``formal``        the three proofs of section 3
``mutants``       every row of the mutant table (section 5)
``formal-pair``   the tracker proof with two uops a group (section 3.2)
``regress``       random tests on the eight builds and the tracker unit
                  testbench, over 200 or 50 seeds (section 2.3)
``model``         the Rumur protocol models (section 3.3)
``synth``         synthesis of every unit and timing of the block (section 8)
``pnr``           layout, unit by unit (section 8)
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
``programs``                       commit logs of the test programs, with
                                   mispredictions, flushes and snoops
``programs_measure``               the same on a quiet system, with
                                   resolution and claim rates and L2-port
                                   counts (section 2.4)
``random_stream``                  random programs, busy ports
``random_quiet``                   random programs, idle ports
``random_squash``                  random programs, busy ports, with uops
                                   offered for issue in their squash cycle
``random_system``                  random programs, busy ports, mixed with
                                   AMOs, LR and SC, device accesses, faults,
                                   L2 errors, satp writes, sfence.vma and
                                   set sweeps that evict and move lines,
                                   with upgrade races and snoops before a
                                   grant (below)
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
``sustained_throughput``           2,000 cycles after a pool of 40 loads and
                                   20 stores is released, each port offered
                                   whenever decode width and queue occupancy
                                   allow, no offer refused (Interface
                                   Specification, section 5.4)
``recovery_branch_commits``        a mispredicted branch that commits in its
                                   recovery cycle, with younger claimed loads
                                   in the EIQ whose tags wrap past zero
``amo_kinds``                      every AMO function, word and doubleword, on
                                   absent, clean, dirty and stack-cache lines
``base_restore``                   recovery with sp, s0, gp and tp each KNOWN,
                                   PENDING and UNKNOWN in the checkpoint, on
                                   wrong paths that rewrite every base
``base_flush``                     full flushes after each base was changed by
                                   addi, a late producer or a load
``sc_paths``                       SC without a reservation, LR and SC around
                                   own stores and AMOs
``and_idioms``                     and with x0 and with two registers, used as
                                   bases
``ctrl_writes``                    ``EARLY_EN`` cleared under traffic, then
                                   ``CNT_CLEAR``
``nc_early``                       resolved loads to device memory
``wb_snoops``                      dirty evictions of one set under frequent
                                   snoops and a slow snoop-response channel
``atomic_mshr``                    AMO and SC behind a long producer while
                                   younger misses take every MSHR, and AMOs
                                   failed by the L2 on their own GetM
``drain_on_fill``                  a store held at commit for a swept number
                                   of cycles drains into the line of a
                                   younger load's miss around its fill
``atomic_on_fill``                 an AMO, or an SC after an LR, held at its
                                   start for a swept number of cycles finds
                                   its line in a younger load's MSHR around
                                   the fill
``atomic_join_wake``               an AMO held at its start for a swept
                                   number of cycles misses into a younger
                                   load's MSHR around its wake, with an L2
                                   error on the line or a stack-cache fill
``recovery_positions``             recoveries released 2 cycles before to 2
                                   cycles after decode, issue, claim, snoop,
                                   replay, walk start, ROB head and full-queue
                                   events, some followed by a flush
``recovery_full_queues``           load or store queue filled by a wrong path,
                                   recovery 1 to 3 cycles later, allocation in
                                   the next cycle
``recovery_sequences``             back-to-back recoveries, branches that
                                   commit in their own recovery cycle, flushes
                                   1 and 2 cycles after a recovery
``atomic_l2_error``                AMO, LR and SC whose fills the L2 fails (the
                                   SC on the upgrade after a snoop downgrade),
                                   then loads of the line and SCs of a line
                                   reserved before the error
``killmeet_start_recover``         AMO, LR, SC and non-cacheable load and
                                   store with a recovery from a younger
                                   branch one cycle before the start request
                                   rises, in the rise cycle, one and two
                                   cycles after it, in the grant cycle and
                                   after it, and the same uops on the wrong
                                   path of an older branch that commits in
                                   its own recovery cycle, 0 to 3 cycles
                                   after the uop before it commits
``killmeet_start_flush``           the same uops flushed by an interrupt when
                                   they become the oldest, in the rise cycle
                                   and one and two cycles after it, and by a
                                   flush at the commit of the uop before them
``killmeet_store_resolve``         a store with a late base issued in the
                                   cycle of a recovery that squashes it (the
                                   issue presented in the squash cycle) and 1
                                   to 4 cycles before it, and a store that the
                                   recovery keeps, with older and younger
                                   performed loads of its bytes
``killmeet_claim_snoop``           recovery at D+3 to D+6 of squashed claimed
                                   loads, an invalidation of their line
                                   accepted one cycle before, in or after the
                                   recovery cycle, and an older claimed load
                                   of the line that the recovery keeps
``killmeet_dtlb_miss``             loads to cold and fault pages missing the
                                   DTLB, with a recovery or flush 1 to 4
                                   cycles after the squashed load's issue,
                                   and older and later loads of the same pages
``counter_clear_event``            ``CNT_CLEAR`` written inside bursts of one
                                   decode group a cycle, so that counter
                                   events fall in the cycle before, the cycle
                                   of and the cycle after the write, for every
                                   counter
``buserr_clear_drop``              ``BUSERR_STATUS`` cleared from 3 cycles
                                   before to 3 cycles after the drop of a
                                   commit-buffer entry whose GetM fails, with
                                   an earlier drop pending
``ctrl_enable_timing``             ``EARLY_EN`` and ``ELIM_EN`` cleared and set
                                   inside bursts of one group a cycle
``load_error_before_atomic``       a younger load takes the L2 error of its
                                   line ahead of an older AMO, LR or SC, on
                                   the atomic's line and on another line, with
                                   the atomic held until the error is back or
                                   merged into the load's miss
``fed_overflow_rule``              disambiguator overflow on a wrong path,
                                   ended by the recovery, and on the correct
                                   path, ended by the drain of the store queue
``review_walk_end_load``           the oldest load misses the DTLB with its
                                   E2 from 2 cycles before to 2 cycles after
                                   the response of a younger load's walk
``review_walk_end_store``          the same with the oldest uop a store
``review_ninth_cross``             a line-crossing load 10 places from the
                                   head, its first line invalidated 1 to 10
                                   cycles after its issue and its second
                                   part missing, with a younger load of the
                                   first line
``review_squash_pregrant``         a wrong-path load's miss whose line the L2
                                   invalidates between taking the GetS and
                                   granting it, the grant carrying an L2
                                   error or data, with the recovery from the
                                   invalidation's offer to 3 cycles after
                                   the grant
``review_second_lr``               LR, a second LR of the same word and the
                                   SC, started 15 to 50 cycles after the
                                   second LR, with an invalidation of the
                                   line offered behind it, condition 1 of
                                   the constrained pair counted from the
                                   first LR (Design Review, row C7)
``review_nc_after_store``          a store to a line that no cache holds,
                                   then a non-cacheable load or store, with
                                   the L2 answering in 30 to 40 cycles; the
                                   start request must follow the store's
                                   grant
``review_replay_stands``           a load with a KNOWN base behind a slow uop,
                                   its line invalidated 1 to 7 cycles after
                                   its decode; a shown replay must stay
                                   shown until the load is squashed
``review_atomic_claim``            amoadd.d and sc.d with a KNOWN base and
                                   late data, in the group of sp-based loads
                                   or the group before them
``review_flush_fed``               a full flush with 16 committed stores
                                   waiting for their lines and 4 younger
                                   stores, then 24 sp-based loads
``review_fence_claim``             a fence held uncommitted with no store in
                                   flight, then sp-based loads
``review_wide_ppn``                loads and stores to Sv39 leaves with PPN
                                   2^32, each permission check failing or
                                   passing, in S-mode, with SUM and in U-mode
``review_reset_one_edge``          random traffic with a reset of one rising
                                   edge just after a snoop accept, a fill
                                   beat or a decode group, 12 times, with
                                   accesses in the first cycle after reset
``kill_sc_other_line``             SC of the line after the reserved one
                                   (section 5.2)
``kill_walk_across_sfence``        walks accepted before an sfence.vma flush
                                   and answered after it (section 5.2)
``kill_sc_fill_snoops``            stack-cache victims picked while snoops
                                   are in flight (section 5.2)
``kill_lq_dropped_miss``           recoveries just after the issue of a
                                   wrong-path load of a cold stack line
                                   (section 5.2)
``spec_lr_claim``                  loads of the word and of the line of an
                                   LR in flight, the LR's base KNOWN or late,
                                   the line invalidated before the loads
                                   commit in some rounds
``spec_lr_alias``                  LR and SC through two virtual lines of one
                                   physical line, and SC to another frame or
                                   to another line
``spec_link_elim``                 jal and jalr links eliminated, jalr
                                   mispredicted and recovered
``spec_holdoff_bounds``            claims decided in each cycle around the
                                   decode of an sfence.vma and around its
                                   done, and after a recovery that squashes
                                   it
``spec_nc_cross``                  non-cacheable loads that cross a line
``spec_nc_misaligned``             non-cacheable loads misaligned inside a
                                   line
``spec_walk_first``                every walk answered in the cycle after
                                   its request
``spec_wb_commit``                 writebacks in the commit cycle of their
                                   uop, then uses of the learned register
``spec_cross_store_snoop``         snoops of both lines of line-crossing
                                   stores at spread delays
``spec_overflow_cycle``            claims decided in each cycle around the
                                   decode of the store that overflows the
                                   disambiguator
``spec_bare_high``                 accesses with address bits 63:44 set in
                                   Bare mode and with privilege M
``spec_fault_reservation``         an LR, then an LR, SC or AMO that is
                                   misaligned, to device memory or to a
                                   faulting page, then the SC of the
                                   reserved word
``spec_amo_acquire``               an AMO or LR, aq set or clear, waiting for
                                   its start while a younger load reads a
                                   line that the second agent writes before
                                   the lock word the atomic then fetches
``spec_tlbsys_rd``                 satp writes with a destination register,
                                   with addi of that register before and
                                   after the core's writeback
``amo_lookup_flood``               amoadd.d misses granted in M while two
                                   younger loads of its line and the next
                                   replay and 24 younger stack loads miss
``amo_spin_progress``              AMOs and LR/SC pairs on lines the second
                                   agent downgrades in every cycle
``lrsc_progress``                  constrained LR/SC increment loops while the
                                   second agent invalidates the line to write
                                   it whenever this L1 holds it
``snoop_behind_hold``              a snoop queued behind the invalidation of
                                   a reserved line (section 2.5)
``evict_during_hold``              an AMO misses while younger loads miss
                                   on eight lines of its set, so that a
                                   fill waits through its hold, and hit
                                   seven at swept delays
``evict_under_snoops``             dirty and clean evictions while the L2
                                   offers snoops of absent lines back to
                                   back on a slow snoop-response channel
``load_progress``                  a stream of loads while the second agent
                                   takes every loaded line right after each
                                   grant acknowledgement
``evict_reserved_line``            an LR reserves the pseudo-LRU way of its
                                   set while a load misses on a ninth line
                                   of the set at swept delays
``evict_load_held_line``           as above, with two load misses, the
                                   second filling the set while the first
                                   one's line is held for its load
``random_system_slow_walk``        ``random_system`` with half its calls,
                                   walks answered 10 to 80 cycles after the
                                   request and the walker ready in three
                                   cycles of ten
``fill_snoop_flood``               loads of the data and stack sides that
                                   miss while the L2 offers snoops of absent
                                   lines back to back
``store_snoop_after_ack``          a store to an uncached line, then a fence
                                   or three loads of the line, while the L2
                                   snoops the line in the cycle after each
                                   grant acknowledgement
``lr_run_hold``                    240 LRs of one line with no SC, each
                                   behind a store to a line granted 20 to 44
                                   cycles after its request
=================================  ===========================================

``amo_spin_progress`` and ``lrsc_progress`` check the snoop holds of the
Interface Specification, section 7.1, at the ports. ``amo_spin_progress``
keeps a downgrade of each round's line offered in every cycle while the round
runs. Every atomic must complete on the first grant of its line in M, within
31 cycles of that grant's acknowledgement and with no snoop of the line
accepted in between, and a grant in S opens no hold, for an LR as for an AMO.
In the LR/SC rounds no snoop of the line may be accepted from the LR's
completion until the SC's start grant, watched for 32 cycles after the
completion. ``lrsc_progress`` runs 24 constrained increment loops on a
doubleword counter and 24 on a word counter, with 0 to 15 integer uops after
the increment, while the second agent offers an invalidation for a write
whenever this L1 holds a lock line and writes the line directly every 8
cycles while it does not, for the whole run, so the read-back load of each
counter depends on the load install hold as well.
Every SC must succeed on its first try, no snoop of
a lock line may be accepted between an LR's completion and its SC's start
grant, every snoop of a lock line must be accepted within 144 cycles of its
offer (the 128 cycles of section 7.1 and 16 for the two snoop slots), at
least half as many invalidations as loops must be accepted, and each counter
must end in the L2 at its initial value plus its loops. The miss-handling
checker checks the same rules cycle by cycle from the data cache's
reservation events: each hold starts when due, stays only while an atomic,
an LR lookup or a reservation of its line is in place, lasts at most 128
cycles on one line, and does not return to a line whose refused snoop is
still offered. The data-cache checker requires an LR to perform on a line
in M or E.

``evict_during_hold`` runs 48 rounds, each on a fresh data-cache set. Seven
lines of the set are made resident, then an AMO misses on an eighth. Younger
loads wait on slow copies of their bases. They miss on eight more lines of
the set behind a copy of 4 to 19 cycles, and hit the seven lines behind one
of 8 to 55 cycles, swept by one cycle a round. The L2 answers at a fixed 10 cycles and takes every grant
acknowledgement at once. The data cache starts no fill from the AMO's install
until its atomic engine lets the atomic go (Microarchitecture document,
section 4.4), so no line is installed during the hold, and a fill of the set
waits through it and enters as soon as the engine is free. A fill
acknowledged in cycle a chose its victim by cycle a - 4. A round reaches the
case when a fill of the set is acknowledged after the AMO's grant
acknowledgement and no later than 4 cycles after the AMO completes, so that
its victim was chosen while the AMO's line was held.

At the ports the test checks that every AMO completes on the first grant of
its line, within 31 cycles of the grant acknowledgement, and that no PutM or
eviction notice of its line starts in between (Interface Specification,
section 7). The test takes evictions to start in the order their victims
are reported, as the rotation of the writeback buffer gives (Interface
Specification, section 7), so the first eviction of the AMO's line must come
behind the evictions its set still owed at the acknowledgement and those of
the fills that chose their victims during the hold. Values are checked at commit
against the reference model, and the test fails when fewer than 24 rounds
reach the case. Whether the held line was the pseudo-LRU way at that choice
is not seen at the ports, and this form of the test has not been run with
the victim rule taken out of the RTL. ``evict_reserved_line`` leaves the held
line as the pseudo-LRU way and fails without the rule.

The test passed on all eight builds at its default seed, with 46 to 48 of
the 48 rounds reaching the case (46 on 101, 47 on 100, 48 on every other
build), and at seeds 1 to 3 on builds 111 and 000 with 48 rounds each. The
longest hold was 10 cycles. In a run on build 111 at the default seed with
the port events printed, every fill that reached the case was acknowledged
exactly 4 cycles after its AMO completed, so each chose its victim by the
completion cycle, the last cycle of the hold. With the lead of 4 cycles
raised to 60 in a copy of the test, so that fills chosen after the hold
counted as chosen during it, the eviction-order check failed in 44 rounds on
build 111.

``evict_reserved_line`` runs 48 LR/SC pairs, each on a fresh data-cache
set, 24 on doublewords and 24 on words. Seven lines of the set are made
resident, then the LR misses on an eighth, the reserved line, which takes the
last free way. Loads that wait on the LR's result then hit the seven other
lines in the reverse of their install order, in three groups that each wait
on a result of the group before. With the ways filled in order this leaves
the reserved line as the pseudo-LRU victim. A load misses on a ninth line of
the set, its base taken after the first hit through 5 to 8 dependent integer
uops, and the SC follows it. With 2 to 4 uops the ninth fill often came
before the last hits and took one of their lines, so that too few rounds
reached the case on builds 101 and 100 and on seed 7 of build 000, and with
more than 8 the SC starts after the bound of condition 1 in most rounds.
The L2 answers at a fixed 4 cycles, so that the fill and the SC's start fit
in the hold.

The test checks that no PutM or eviction notice of the reserved line starts
within 59 cycles of the LR's completion and before the SC's completion. The
59 cycles are the 63 of condition 1 of the Interface Specification, section
7.1, less a margin for the LR performing before it completes. A round
reaches the case when the ninth line is acknowledged inside that window and
at least 6 cycles after the last hit's result, so that its victim was chosen
after the hits. In such a round the reserved line must never be evicted and
another line of the set must be. An SC whose start is granted within 59
cycles of the LR's completion must succeed. An SC that starts later is
outside condition 1 and may fail. Its outcome is then taken from its
completion: a failed SC must return 1 and the load that reads its word back
must return what the LR read, and a successful SC must return 0 and the load
must return the stored value. Values are checked at commit against the
reference model. The test fails when fewer than 24 rounds reach
the case or fewer than 24 SCs start within the bound. With the held-way term
taken out of the data cache's victim choice in a copy of the RTL, and the
checker's ``a_held_not_dc_victim`` disabled there, the test failed at its
first round on a PutM of the reserved line, and no SC succeeded.

With the sweep of 5 to 8 uops the test passed on builds 111, 101 and 100 at
its default seed and seeds 1 to 20, reaching the case in at least 35 rounds
with at least 32 SCs started within the bound. On build 000 it passed at its
default seed and seeds 1 and 3 to 20 and failed at seed 2 on a data check.
In one round of that seed the ninth fill came before the last hits, a hit
line was fetched again after the reservation hold had ended, its fill
evicted the reserved line, and the SC, whose start was granted 100 cycles
after the LR's completion and so outside condition 1, failed, while the
trace then expected every SC to succeed. Builds 110, 011, 010 and 001 were
not run.

The test now takes the outcome of an SC outside condition 1 from its
completion, as described above. With that change seed 2 of build 000 passed:
41 SCs started within the bound and succeeded, and of the 7 that started
later one failed, returned 1 and left its word as the LR had read it. The
default seed passed on builds 111 and 000, and seed 2 on build 111, with
every SC succeeding.

The new check was run on a copy of the RTL in the build folder with a
deliberate test bug that reports every SC as failed while still performing
its store (``dc/wd_dc_shared.sv``, line 474, ``&& !s2_sc_ok`` removed from
``s3_q.sc_fail``). On build 111 the default seed and seed 2 both failed with
82 errors: the 48 read-back loads returned the stored value where a failed
SC must leave the word as the LR read it, and the 34 SCs started within the
bound failed.

``evict_load_held_line`` checks the victim rule for load install holds. Each
of its 48 rounds sets up a fresh data-cache set as ``evict_reserved_line``
does, so that the reserved line is held and is the pseudo-LRU way, but its
last group of hits takes lines 4 and 3 only. Lines 1 and 2, in the two lowest
ways, are not loaded again, so their eviction replays no load of the round.
Two loads then miss on two more lines of the set. Their bases come from the
result that the last hits wait on, the second 0 to 3 integer uops behind the
first. The first fill takes the lowest way that is not held, and its line is
then held for its load. That install leaves the pseudo-LRU tree on the
reserved line, so the second fill, right behind it, again finds the
pseudo-LRU way held, and a victim choice that skipped only the shared hold
would take the first line. The L2 answers at a fixed 4 cycles and always
takes grant acknowledgements, so each acknowledgement is taken in the cycle
after its install, and a fill acknowledged in cycle a chose its victim by
cycle a - 4. A round reaches the case when that cycle of the second fill
comes before the first load's result, within LOAD_HOLD cycles of the first
install, and within 59 cycles of the LR's completion and before the SC's
completion. In such a round the first line must not be evicted and its load
must complete with one install of its line, and in every round the reserved
line must stay for those 59 cycles. A round whose first load completes from a
copy decoded after its line was requested is left out, because that copy
merged into the MSHR of a squashed one and has no hold of its own (Interface
Specification, section 7.1). Values are checked at commit against the
reference model, and the test fails when fewer than 24 rounds reach the case.
The miss-handling checker checks the rule itself in every test: no line held
for a load is reported as a victim by the cache that installed it
(``a_load_held_not_dc_victim``, ``a_load_held_not_sc_victim``).

On the RTL before load install holds entered the victim choice, run with the
checkers of that RTL, the test failed on build 111 at its default seed and
seeds 1 and 2: in 46 to 48 of the 48 rounds the first line was evicted by the
second fill and its load completed after a second install, and the SCs of
the rounds that then outlasted the reservation failed. With the rule it
passed on builds 101, 100 and 000 at its default seed and seeds 1 to 20 (and
seed 24 on build 000), reaching the case in at least 45 rounds. Earlier forms
of the test, which also hit lines 2 and 1, passed on build 111 at seeds 1 to
20 but failed on build 000 at seeds 17 and 24 and on build 100 at seed 3. In those rounds the
first fill evicted line 1 while its load was still uncommitted, the load was
replayed, and the flush squashed the first load after it had allocated the
MSHR, so its copy decoded again had no hold. The present form was not run
with the rule on builds 111, 110, 011, 010 and 001.

``evict_under_snoops`` stores to twelve lines of one set and loads twelve
lines of another in each of 24 rounds, so that every round owes eight
evictions, four of them PutM. The L2 model offers snoops of lines this L1
does not hold in every cycle it can (``flood_pct``) and takes an answer only
once the other open snoop has had time to answer as well
(``answer_pairs``), so that an answer is ready at every message boundary
while snoops are accepted. A set owes an eviction once the L2 has taken grant
acknowledgements for more of its lines than the 8 ways, and the test counts
the cycles with ``l2_lsu_srsp_ready`` high from that acknowledgement to the
first beat of the set's next eviction against the bound of 80. The checker
counts the same cycles from the victim report for every writeback entry
(``a_evict_srsp_bound``). With the snoop hold-off taken out of a copy of the
RTL, that assertion failed in this test.

``load_progress`` checks the load install hold. It runs 48 rounds of three
loads, one sp-based load claimed early (from the stack cache where it is
built) and two loads on eight lines of a data page, on both load pipes. An
invalidation that writes nothing waits behind every grant of each of these
twelve lines, so the L2 model offers it in the first cycle after the grant
acknowledgement. Every load must return its trace value within 1,024
cycles of its decode (16 MSHR rounds of 64 cycles: 24 cycles of L2 latency,
two beats, a fill of at most 7 cycles and the 16-cycle hold), every snoop of
these lines must be accepted within 144 cycles of its offer, at least one
invalidation a round must be accepted, and commits must never stop for the
testbench's stall limit. The miss-handling checker checks the load holds
cycle by cycle: an install for a load's miss starts its MSHR's hold in the
next cycle, no snoop of a held line is accepted, a hold lasts at most
LOAD_HOLD cycles and only while its first waiter is the load, and no hold of
either kind returns to a line whose snoop a load hold refused while that
snoop is still offered.

``fill_snoop_flood`` checks the fill priority of the Interface Specification,
section 7. From 40 cycles before each of ten loads misses (six on lines of a
data page, four sp-based, which go to the stack cache where it is built) the
L2 model offers a snoop of a line this L1 does not hold whenever no snoop
waits, with the snoop-response channel always ready, so that both snoop
slots stay busy. The grant acknowledgement must be offered within 49 cycles
of the last grant beat (a lone line installs within 48), the load must
return within 64 cycles of that beat, and every snoop must be answered within
8 cycles of its acceptance. The stream stops 1,500 cycles after the grant if
the load has not returned, so that later rounds still run.

``store_snoop_after_ack`` checks the store install hold of section 7.1. Each
of 16 rounds stores to a line that is not cached, then runs a fence (eight
rounds) or three loads of other doublewords of the line with a base that
writes back 8 to 32 cycles late (eight rounds). Whenever the L2 takes a
request for the line, it queues a snoop of it, an invalidation in even rounds
and a downgrade in odd ones, which it offers in the cycle after the grant
acknowledgement. In the fence rounds the line must be requested by exactly
one GetM, the first snoop accepted after that grant must come within 25
cycles of its offer (17 for the hold and 8 for the other conditions of snoop
ready) and its answer must carry the stored doubleword, and the fence must
complete within 200 cycles of the acknowledgement. In the load rounds each
load must return within 200 cycles of its issue or of the line's first
acknowledgement, whichever is later. A round stops drawing snoops after 16
grants of its line or 1,500 cycles.

``lr_run_hold`` checks that a start on a held line changes nothing (section
7.1). It runs 240 LRs of one word with no SC, each behind a store to a fresh
line, while the L2 grants every request 20 to 44 cycles after taking it. No
snoop is offered during the first 120 LRs. After them an invalidation, or a
downgrade in one of three, of the LR's line is offered 40 to 160 cycles after
the previous one was accepted, and each must be accepted within 136 cycles
of its offer (the 128 cycles of the shared register and 8 for the store
fills). The miss-handling checker's ``a_hold_bound`` checks the hold length
in every cycle.

``review_second_lr`` counts condition 1 of the constrained pair from the
first LR, which started the line's hold. In the rounds whose SC is granted
within 59 cycles of the first LR's completion (63 less a margin of 4 for the
LR performing before it completes) the SC must succeed and no snoop of the
line may be accepted before its start grant. In every round the invalidation
offered after the second LR must be accepted within 4 cycles of the end of
the first LR's hold, which is 66 cycles after that LR's completion, or 35
cycles after the SC's start grant when the SC starts inside the hold. At
least three rounds must start their SC more than 63 cycles after the first
LR and within 59 of the second, so that a hold extended by the second LR
would be seen. The SC of the other rounds may succeed or fail.

``random_system_slow_walk`` runs ``random_system`` with half its calls and
with the page walker answering 10 to 80 cycles after a request and ready in
three cycles of ten, so that many loads wait for walks and misses while
atomics are granted their lines in M. It checks what ``random_system``
checks, except that its default seed is not required to reach every kind of
uop and eviction.

The ``killmeet`` tests hold each round's branch and place the recovery, the
flush and the grant from what the ports show (the cycle the start request
rises, the commit of the uop before the ordered one, or the issue of the
store or load), and fail when a planned position is never reached. Every cycle they check that the start request names the oldest
live uop that needs an ordered start, is held until its grant, is gone
from the cycle after the grant and is never shown in the cycle its uop is
squashed (Interface Specification, section 3.6). A replay once shown stays
shown, or an older load is shown, until its load is squashed, and a load
that no event meets is never shown (section 3.5). A younger load that
performed before a kept store issued is shown before any younger one, and
a claimed load whose early stack-cache read returned data and whose line
is invalidated from its claim on is shown by the cycle the snoop answer is
offered. Results, values and faults are checked at commit by the core
model. The tests do not check the first cycle in which a store
resolution's replay is shown, because the Interface Specification gives no
cycle for the resolution event relative to the store's issue. The loads
after an LR or SC get a late base, so that they are not claimed (section
2.6). All five passed in each of the eight builds, run alone with
``dv/tb/run.sh`` and in the clean-clone run of ``make ci`` of section 6.

The ``review`` tests build the cases of rows C2 and C3 of the Design Review
and fail when a case is never reached. ``review_walk_end_load`` and
``review_walk_end_store`` hold the walk response and the base of the oldest
uop, so that its E2 falls from 2 cycles before to 2 cycles after the
response cycle, in the response cycle in 10 of 26 rounds. The uop must
complete after a walk of its own page has answered, and its value or the
stored doubleword is checked at commit. A lost wake leaves the oldest uop
waiting, and the test fails when nothing commits for 2,000 cycles.
``review_ninth_cross`` places a snoop invalidation of the first line 1 to
10 cycles after the crossing load issues alone. When the invalidation is
accepted 3 or more cycles after that issue, the first part has performed,
and from the cycle the snoop answer is offered, or from the first cycle the
load is shown, until the flush from it, the replay port must show exactly
that load (Interface Specification, section 3.5). Before that only the
crossing load or the younger load of its line may be shown. A round counts
as the review case when the answer is offered no later than the cycle after
the second part's E4, taken as 3 cycles after the last cycle before the
second line's GetS in which a load port was not ready, with 8 or more older
loads uncommitted.

On a copy of the testbench each of the three failed when its stimulus was
removed (the walk response not placed, the invalidation not sent) and when
its expectation was inverted. The walk tests also failed on the cycle
watchdog when the walk of the missing uop's page was never answered, and
``review_ninth_cross`` failed in every review-case round when the replay
port was read as empty, or as showing the younger load, in the cycle after
the second part's E4. The three passed in each of the eight builds, run
alone with ``dv/tb/run.sh`` in 1.4 s to 6.1 s each, and again in the
clean-clone run of ``make ci`` of section 6.

``review_squash_pregrant`` builds the window of row C4 that
``review_squash_snoop`` leaves out. In each of its 36 rounds a wrong-path
load misses on a fresh line, and the L2 model invalidates that line after
taking the GetS, as a second agent writing it before the grant
(``pregrant_line``). The grant is held until 24 cycles after the GetS and
carries an L2 error in half of the rounds and data in the others. The
recovery falls in the first cycle the invalidation is offered, between its
answer and the grant, or from 3 cycles before to 3 cycles after the grant's
first beat, each position in two rounds of each kind, and the test fails
when a position is not reached. After its squash cycle no result or replay
may name the squashed load unless a live load that took its tag could own
it, and the L2 model fails any snoop answered after more than 8 cycles. The
correct path then loads the line through a live register and through a
dead one that reads the doubleword the second agent wrote before the grant,
and the core model checks both values. Sixteen misses after the rounds must
be open at the L2 at once, so no MSHR may stay taken. At the end every round
line is invalidated, and an answer with data is legal only for a line the L2
model lists in E or M. The test passed on each of the eight builds, run
alone with ``dv/tb/run.sh`` in 2 s to 6 s. On a copy of the testbench
whose result check disregarded the live load that had taken the squashed
load's tag, it failed on the results of that load. In builds 111, 101 and
000, whose rounds were printed, no squashed load had a result before its
squash, so the result check was met only by the loads that took the tags.

``amo_release_order`` covers the first form of row S2. Its 16 rounds hold a
store to another line in the commit buffer behind a late GetM while the
``amoswap.w.rl`` that frees the lock is the oldest uop, and 8 more rounds do
the same with the store to the next doubleword of the lock line, whose
upgrade is answered late. The second agent reads the lock line by downgrades
every 5 cycles. When the L2 receives the lock free, the older store's GetM
must have been granted, the same answer must carry the stored doubleword
when it is on the lock line, and a read of the data line must return it.
All 24 rounds reached the AMO as the oldest uop behind the buffered store on
each of the eight builds, where the test passed. It failed on a copy of the
testbench that expected the inverted data word in the same-line answer.

In ``atomic_l2_error`` younger accesses to the failed line take their base
from the atomic's result, so that no load can reach the L2 ahead of the
atomic and take its error response. Each failed atomic must take the
expected fault and tval, the load after it must return the old value, and an
AMO, LR or SC failed by the L2 must clear the reservation, so that the SCs
after it fail. An LR fetches its line with GetM, so an SC meets an L2
error only on the upgrade after a snoop downgrade, which the test forces.
The test passes on all eight builds in ``make test``.

``atomic_mshr`` fails the line of every fourth atomic once at the L2, and in
those rounds the load of the line after the atomic takes its base from the
atomic's result in the same way. Its earlier form loaded the line through the
atomic's own base register. On build 110 that load missed ahead of the
atomic and took the error response while the atomic waited for its start
grant. The MSHR was released before the atomic's miss reached the
miss-handling unit, so the atomic missed again on its own GetM and
performed, as section 7 of the Interface Specification allows. The test now also checks at the L2 port that each
failed line was answered with exactly one error, and to a GetM, which only
the atomic sends for that line. The store-queue checker asserts
(``a_amo_error_faults``) that an atomic whose MSHR wakes with an error while
the atomic waits on it completes with an access fault. It fired in
``atomic_l2_error``, ``atomic_join_wake``, ``atomic_mshr`` and
``load_error_before_atomic`` on a copy of the RTL in which the atomic
sequencer ignored the error of a wake. The reworked test passed on all eight
builds, with 20 other atomic and L2-error tests, run alone with
``dv/tb/run.sh``, and on build 110 with seeds 1 to 8.

The core model checks that a replay never names a load already committed.
The check was seen to fire in ``lq_order_four`` and ``lq_order_eight`` on a
copy of the RTL in which the replay port ignored the loads committed in its
own cycle, together with the load-queue checker's
``replay_performed_load``.

``sustained_throughput`` counts three kinds of refusal in its window: an issue
port whose ready is low while the core offers it, decode ready low while a
group is presented, and an sp-based load of the window that is not claimed at
D+4. The core model presents a group only within the budget of section 5.4 of
the Interface Specification (64 loads, and 28 store-queue uops, with the
entries of the cycle's own commits counted as taken), so a decode ready low
that it sees is the block's. The test prints the offers and acceptances of
each port, the refusals, the share of cycles with the full mix offered and the
longest run of such cycles. The full build fails on any refusal, and the other
builds print the figures without a pass mark. Every build also fails when its
stimulus goes wrong: a pool uop claimed or issued outside the window, or an L2
request in the window. The full build also fails when two loads are offered on
one bank or a back-end load goes to a stack line, which section 5.4 excludes.

The five rule tests check meeting points and enable cycles that the Interface
Specification states in sections 5.2, 6.2 and 9. They decode their bursts
with no decode bubble, so that each rule is met in the cycle before, in and
after its event.

``counter_clear_event`` holds commit behind a long uop during each burst and
reads all 20 counters before anything else is decoded. It fails when a burst
is not decoded in consecutive cycles or when a counter of the burst has no
event in one of the three cycles around the write. Each counter must lie
between its events after the write and those events plus the events of the
write cycle, with T2 events at D+2 and claim events at D+4. Loads are counted
from the reference model's resolution at T2 and from the claim port, and each
burst is built so that its unclaimed loads have one drop cause. The
micro-TLB keeps a translation that faults and one of non-cacheable memory
(Interface Specification, section 5.2), so after two passes over their pages
the fault and device bursts are checked exactly against ``DROP_FAULT`` and
``DROP_NONCACHE``, with ``DROP_UTLB_MISS`` at zero. In builds without the
disambiguator a store in flight fails claim condition 7 and counts in
``DROP_UNRESOLVED``.

``buserr_clear_drop`` takes the drop cycle from rounds without an earlier
drop, as the cycle before the interrupt rises, since the interrupt follows
``PENDING`` and a register changes in the cycle after its event. With a fixed
L2 latency the drop follows the failing GetM by a fixed delay, which every
such round rechecks. The interrupt is then checked in every cycle around the
drop and the clear, and ``PENDING`` and ``BUSERR_ADDR`` at the end of each
round.

``ctrl_enable_timing`` checks every load's claim against the ``EARLY_EN``
value for its D+4 and every addi's elimination against the ``ELIM_EN`` value
for its T2, and ``DROP_DISABLED`` against the loads decided with ``EARLY_EN``
clear. The core model takes both values from the CTRL writes it presents, in
every test.

``load_error_before_atomic`` runs 16 rounds with the L2 answering after a
fixed 60 cycles. The core model checks the fault and tval of the load or the
atomic, the atomic's rd value, and the SC results that show the reservation
kept across the load's trap or cleared by the failed LR.

``fed_overflow_rule`` expects no claim while a store-queue uop without an
entry is uncommitted, claims from the first group after the recovery that
squashed every such uop, and claims after 100 cycles with no uop in flight.
It checks ``DROP_OVERFLOW`` against the loads dropped while overflowed. The
overflow is a state of the disambiguator at D+4, so a younger store that
overflows it before an older load's claim drops that load as well. The test
therefore decodes the next overflowing stores only after the claims of the
loads before them, and fails when they come earlier.

Section 5.4 gives the claim rate for the full build only, so in the other
builds ``ctrl_enable_timing`` and ``fed_overflow_rule`` accept a load that is
dropped with the EIQ full where a claim is due, and check that
``DROP_EIQ_FULL`` counts exactly those loads.

The five tests in their present form passed on all eight builds in the
clean-clone run of ``make ci`` of section 6. Before it, builds 011, 010, 001
and 000 ran them before the gap that
``fed_overflow_rule`` now leaves before the stores that overflow the
disambiguator again, and 110 and 100 also before claims around the EIQ burst
of ``counter_clear_event`` were required only with the stack cache. There
every test passed except ``counter_clear_event`` on 100, for want of claims
around that burst, and ``fed_overflow_rule`` on 011 and 001, which failed as
111 and 101 did before the gap.

The ``spec`` tests check, at the ports, the points of the Interface
Specification that were settled last. ``spec_lr_claim`` decides 32 loads of
an LR's line, half of them of its word, while the LR waits for its start, with
the LR's base KNOWN in 12 rounds and late in 4. Each must be claimed with the
disambiguator and dropped without it, where it must count in
``DROP_UNRESOLVED`` (section 5.2). In 4 rounds the line is invalidated after
the loads have read it, and the core model requires their replay.
``spec_holdoff_bounds`` decodes single-uop groups around an sfence.vma of an
unrelated page, so that loads are decided at D+4 in each cycle from 3 before
to 3 after its decode, and in the cycles up to its done, shifted by one cycle
in every other round. A load must be claimed exactly when
it is decided in the decode cycle or earlier, or after done. In the full
build every load decided 4 to 12 cycles after the hold-off ends, by done or by
a recovery that squashes the sfence, must be claimed.
``spec_overflow_cycle`` decides loads in each cycle from one before to two
after the decode of the store that overflows the disambiguator, and a load
must be claimed exactly when it is decided in that decode cycle or earlier. ``spec_walk_first``
answers every walk in the cycle after its request transfer, with the walker
ready whenever no walk is open. ``spec_wb_commit`` presents at least 12
writebacks in the commit cycle of their uop, after which the learned register
must give eliminations and claims. ``spec_cross_store_snoop`` snoops both
lines of 24 line-crossing stores at spread delays, and the L2 model checks
every byte of each answer with data against the values that byte may hold.
``spec_lr_alias`` expects 8 SCs to succeed through the other virtual line of
the reserved physical line and 8 to fail. ``spec_link_elim`` requires every
link of 16 jal and jalr uops to be eliminated with its PC plus 4 in builds
that track all registers, any link eliminated elsewhere to carry that value,
and 4 mispredicted jalr to recover. ``spec_bare_high`` expects access faults for 30
loads and stores above the physical address space, in Bare mode and with
privilege M. ``spec_nc_cross`` and ``spec_nc_misaligned`` expect load access
faults for 22 non-cacheable loads each, crossing a line or misaligned inside
one, between aligned loads that must return data.

On the current RTL every ``spec`` test passed on each of the eight builds,
run alone with ``dv/tb/run.sh``, except ``spec_nc_misaligned``, which failed
on all eight. A non-cacheable load misaligned inside a line is sent to the L2
as one read that is not naturally aligned and returns data, where section 3.4
of the Interface Specification requires a load access fault. With them,
``counter_clear_event``, ``fed_overflow_rule``, the LR and SC tests, the
sfence.vma tests and ``killmeet_start_recover`` passed on all eight builds.
On build 100 ``spec_holdoff_bounds`` ran, and passed, only before its rounds
were shifted by one cycle. ``make test`` and ``make ci`` have not been run
with them.

``spec_fault_reservation`` reserves a fresh line with an LR in each of its
18 rounds, then runs an LR, SC or AMO that faults without performing, then
the SC of the reserved word. The faulting uop is a misaligned LR or SC of
another line, a misaligned AMO of another doubleword of the reserved line,
an LR, SC or AMO of device memory, an LR or AMO of a page whose walk faults,
or a misaligned SC of the reserved word itself, each as a doubleword and as
a word. The reference model leaves the reservation as it was after such a
uop (Interface Specification, section 6.1), so the core model requires the
SC to succeed, the load after it to read what it wrote and the loads around
a misaligned AMO's target to read the old data. The loads after the SC take
their base from its result, so that no load of the line misses ahead of the
LR. The test fails a round that leaves conditions 1 and 2 of section 7.1:
the SC's start grant must come at most 63 cycles after the LR's grant or the
last grant of its line before the LR completed, no request for the line may
follow the LR's completion before the SC completes, and the SC must
complete within 32 cycles of its start grant. No snoop is offered, and no
non-cacheable request may reach the L2. Every SC was granted 20 to 39
cycles after the LR's line arrived, and the test passed on each of the
eight builds. It failed on a copy of the reference model in which a
faulting atomic cleared the reservation.

``spec_amo_acquire`` checks the acquire order of section 6.1 through a lock
word. In each of its 16 rounds an AMO or an LR of a fresh lock line waits
for its start behind a slow uop, with ``aq`` set in half of the rounds and
clear in the others, while a younger load reads a data word that this L1
holds. Once that load has performed, the second agent writes the data word
through an invalidation and, after its answer, the lock word, through an
invalidation in the rounds where this L1 holds the lock line. The atomic
then fetches the lock line, must return the lock word its grant carries,
and the younger load must commit the new data word when the atomic returned
the new lock word. In all 16 rounds on each build the younger load returned
the old data before the atomic's start grant and was replayed, and the test
passed on each of the eight builds. It failed on a copy of the testbench
that left out the second agent's write of the data word, where the younger
load committed the old data after the atomic had returned the new lock
word. On a copy of the core model that ignored the replay port, the
load-queue checker's ``no_commit_while_owed`` stopped the run.

``spec_tlbsys_rd`` presents 8 satp writes with a destination register,
which the core model now executes and writes back like any other uop and
completes on ``lsu_core_sfence_done``. rd is KNOWN before the satp write,
and an addi of rd decoded in the same group or the next one must not be
eliminated. An addi of rd decoded after the core's writeback of the old
satp must be eliminated with that value plus its immediate, and the
reference model checks every elimination at T2 (Interface Specification,
section 4.1). Half of the rounds use x10 and half use s0, so builds that
track only sp and s0 check the learned value in 4 rounds. The test passed
on each of the eight builds. It failed on a copy of the core model that
presented the satp write with rd zero on the decode port while the
reference model kept rd.

``random_system`` runs the random programs of ``random_stream`` on busy
ports and places up to three system uops after every call. The system uops
are listed below.

- AMOs of all nine functions at both widths on 16 lines whose other words
  the second agent writes, some misaligned and some taking the previous
  result as operand, and loads that read them back.
- LR and SC on four lock lines: constrained pairs with up to six uops
  between, lone LRs, SCs without a reservation, SCs to another word or
  another line, pairs around an AMO, and misaligned and device LR and SC.
- Device loads and stores, naturally aligned and misaligned, reads of two
  lines whose reads the L2 fails, and writes whose acknowledgement carries
  an error.
- Loads, stores and AMOs in each page of the fault window of the page-walk
  model (page faults, access faults and pages that only refuse stores).
- Loads, AMOs and LRs of four lines whose every fill the L2 fails, and
  stores to two more such lines, which are dropped and leave
  ``BUSERR_STATUS`` pending at one of their addresses.
- satp writes that change the ASID or the mode but no mapping, and
  sfence.vma with and without rs1 and rs2.
- Sweeps of ten lines, loaded or stored back to back, in the data-cache set
  of a lock line (which also holds atomic lines), taken from twelve lines
  4 KB apart, so that the set's fills evict lock, atomic and sweep lines,
  clean and dirty. Only the first two doublewords of a sweep line are used,
  so that a later sweep reads what an earlier one stored.
- An LR, then a sweep of its set in which each load waits for the result of
  the one before, then the SC. The sweep outlasts the reservation hold of
  the Interface Specification, section 7.1, so its fills can evict the
  reserved line before the SC.
- Seven lines 2 KB apart in one stack-cache set, loaded or stored through
  s0, one of them also read through another base, which moves it to the
  data cache and back.

A run has 1,200 calls, each followed by up to three system uops, and the
plusarg ``SYSTEM_CALLS`` sets another count. The program limit is 2,000
cycles a call plus 500,000, and the test watchdog 100,000 cycles more. The
log lists how often each of 50 kinds was drawn: the 32 kinds of the list
above (with the loads of the AMO lines and the fault-window loads that do
not fault) and the nine AMO functions at both widths. The line ``MEASURE
random_system_kinds`` gives the number of kinds drawn at least once. The
default seed must draw all 50, so a shorter default fails the test. A run
with a seed only prints its count, because the rarest kinds make up less
than one system uop in a hundred (11 of about 1,800 for the default seed)
and a seed can miss one.

The L2 model holds 30 % of the upgrades offered behind an invalidation of
their line (``race_hint_pct``). After taking a request it lets the second
agent write the line first in 8 % of the upgrades and in 8 % of the other
GetS and GetM requests (``pregrant_upgrade_pct`` and ``pregrant_pct``): it
offers an invalidation of the line and holds the grant until the answer is
in. Upgrades of each lock line from S fail up to twice. Both shares can be
set with the plusargs ``PREGRANT_UPGRADE_PCT`` and ``PREGRANT_PCT``.

The block may fail an SC, so the LR and SC of the lock lines are judged at
their completion from what the ports show, and not from the trace. The LR
and SC destinations are never read, so the trace stays valid whichever
outcome is taken, and the lock words are read only by LRs, which must
return what the judged SCs left. The judge sets the reservation when an LR
completes and clears it on an SC, on an invalidation of its line accepted or
an eviction notice of its line offered after that, and on an atomic whose
fill fails (Interface Specification, section 6.1). An event between the
start grant of the LR or the SC and its completion can fall on either side
of its perform, so both outcomes are legal, unless the event comes before a
grant of the line inside that window, which the atomic performs after. An
SC that fails with no event seen waits 80 ready cycles of the
snoop-response channel for an eviction notice of its line, because a notice
can be offered that late after its eviction (Interface Specification,
section 7). An LR, SC or AMO between the pair that faults on its address or
its translation leaves the reservation as it was (Interface Specification,
section 6.1), so it changes neither outcome. An LR or SC may take an access
fault only after an L2 error on its line inside its window, and must take
it then.

The line ``MEASURE random_system_evictions`` gives the PutM messages and
eviction notices seen, the evictions of lock lines, the SC outcomes that an
eviction of the reserved line decided, the evictions of lines whose last
access was steered to the stack cache, and the moves between the caches that
steering implies (counted as in ``programs``). An SC outcome counts as
decided by an eviction when an eviction notice of the reserved line cleared
the reservation before the SC, fell inside the SC's window so that either
outcome was legal, or explained a failed SC within the 80 ready cycles. The
default seed must decide at least one SC outcome this way, and on builds
with the stack cache it must evict at least one stack-side line and move at
least one line. Other seeds only print the figures.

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

``make regress`` runs every top-level test whose program is drawn from the
seed on all eight builds, and the tracker unit testbench in both tracking
builds. Builds 111 and 000 and the unit testbench run seeds 1 to 200, and the
other six builds seeds 1 to 50. The top-level tests are ``random_stream``,
``random_quiet``, ``random_squash``, ``snoop_stress``, ``reset_traffic``,
``snoop_burst``, ``forward_bytes``, ``lrsc_progress``, which draws the
number of uops between each LR and its SC from the seed, and
``random_system``. The other top-level
tests take only data values and the timing of the core and L2 models from the
seed. A seed count given to the script applies to every build. The builds
are compiled one at a time, in the order
111, 000, 110, 101, 100, 011, 010, 001 (``REGRESS_BUILDS``), and the runs of
a build go three at a time (``REGRESS_JOBS``), with every bound checker on.
A run passes when it exits cleanly within ``TEST_TIMEOUT`` (900 s by
default), prints its pass verdict and reports no failed assertion. A failed
build or a missing run also fails the regression. The verdict of every seed
and a count line with the CPU seconds of each test and build are kept in
``results_<test>_<build>.txt`` in the build folder.

The CPU time of one seed is listed below, as the mean over the seeds of the
release-scope run (for ``random_stream`` and ``snoop_stress`` over the
earlier run on the same scope, and for ``random_system`` over seeds 1 to 10
at its present length). From it the whole regression takes about 88,000 CPU
seconds (about 24,900 for build 111, 21,600 for build 000, 6,000 for each
other build, 1,000 for the unit testbench and about 500 for each testbench
build), or about 8 hours with three runs at a time on free cores.
``random_system`` takes about 39,000 of them.

==================  ==========  ==========
Test                Build 111   Build 000
==================  ==========  ==========
``random_stream``   7.6 s       5.7 s
``random_quiet``    4.1 s       2.2 s
``random_squash``   8.4 s       5.4 s
``snoop_stress``    23.4 s      33.2 s
``reset_traffic``   5.8 s       4.4 s
``snoop_burst``     7.7 s       6.1 s
``forward_bytes``   3.3 s       2.8 s
``lrsc_progress``   1.4 s       not run
``random_system``   62.4 s      45.8 s
==================  ==========  ==========

The release-scope run covered, on builds 111 and 000, the tests that had not
yet run at that scope. It used the RTL and testbench of commit 1144937 and
the script of commit 3346760, on a machine shared with layouts and other
testbench builds. Its results are listed below, with CPU seconds summed over
the seeds run.

==========================  =====  ======  ======  ======  ======
Run                         Build  Seeds   Passed  Failed  CPU s
==========================  =====  ======  ======  ======  ======
``random_quiet``            111    1-200   200     0       818
``random_squash``           111    1-200   199     1       1,677
``reset_traffic``           111    1-200   197     3       1,484
``snoop_burst``             111    1-200   200     0       1,531
``forward_bytes``           111    1-200   200     0       662
``lrsc_progress``           111    1-200   200     0       288
``random_quiet``            000    1-200   200     0       447
``random_squash``           000    1-200   197     3       1,083
``reset_traffic``           000    1-200   200     0       880
``snoop_burst``             000    1-200   200     0       1,226
``forward_bytes``           000    1-154   154     0       435
==========================  =====  ======  ======  ======  ======

Seed 141 of ``random_squash`` on build 111 stopped on ``no_commit_while_owed``
of ``wd_lq_checker``, and again when it was rerun. A load in E3 in the cycle
c of an invalidation notice of its line performed in E4, and the core
committed it with its result in c+2. Section 3.5 of the Interface
Specification allows that commit, because a snoop invalidation seen in c is
ordered after the commits of cycles c, c+1 and c+2. The assertion counted the
load as owing its replay from the cycle the notice met it, one cycle early.
For a mark that first shows in the cycle a notice meets the load, the count
now starts a cycle later. Seeds 83 and 192 on build 000 stopped on the same
assertion in the same way, and the three seeds pass with the corrected
checker. The other seeds have not been rerun with it.

Seed 126 of ``random_squash`` on build 000 stopped on
``a_atomic_done_in_hold`` of ``wd_mhu_checker`` in cycle 2249. An amoadd.d
to the physical line 0x3f80020b40 sent its GetM from I in cycle 2194, its
line was installed in M in cycle 2217, and the atomic performed its write in
cycle 2234. Its completion then waited for the store-queue completion port,
which the store pipe took in every cycle for the completions of younger
stores until the install hold of the line had run out. Section 7.1 of the
Interface Specification requires the atomic to complete within ATOMIC_HOLD
(32) cycles of its install, so the store queue was at fault. While the
sequencer holds a completion, the store queue now stops issues and retries
into the store pipe, and the completion leaves within five cycles (Interface
Specification, section 3.3). ``a_atom_done_leaves`` of ``wd_sq_checker``
checks that bound, and the seed is listed in ``dv/tests/seeds.txt``.

With this change, the seed passes on builds 000 and 111. On build 000,
``random_squash`` seeds 40, 83, 120 to 135, 141 and 192, ``random_stream``
seed 52, ``snoop_stress`` seed 12, the atomic tests (``amo_*``, ``atomic_*``,
``lrsc_*``), ``load_error_before_atomic``, ``snoop_stress``, ``throughput``
and the default seeds of ``random_squash`` and ``random_stream`` pass. On
build 111, ``random_squash`` seeds 120 to 135 and its default seed, the same
atomic tests, ``load_error_before_atomic``, ``snoop_stress``, ``throughput``
and ``sustained_throughput`` pass. ``nc_errors``, ``nc_early``,
``spec_nc_cross``, ``spec_nc_misaligned``, ``sc_paths``,
``kill_sc_other_line`` and ``store_load_replay`` pass on both builds. The
other tests and builds have not been run with it.

Seeds 109, 110 and 111 of ``reset_traffic`` on build 111 reached the 900 s
limit without output, with about 1.4 s of user time and 110 s of system time
each, while the machine was short of memory. Each passed when it was run
again with the same binary and pass rule, in 5.5 to 7.1 CPU seconds. They
count as failed in the table, but no fault of the block or the testbench is
known behind them.

The first attempt of ``forward_bytes`` and ``lrsc_progress`` on build 111 was
stopped from outside the regression, and its runs from seed 119 and seed 12 on
ended without output or CPU time. Both tests ran again in full, and the table
gives the second attempt. On build 000 the run was stopped for time after
seed 154 of ``forward_bytes``, so ``lrsc_progress`` did not run there.

``snoop_stress`` and ``random_stream`` have not run on this commit, nor the
tracker unit testbench, and the other six builds have not run at 50 seeds.

The runs below came earlier, on older RTL.

Two runs gave the results below. CPU seconds are summed over the seeds run.
The full build and the unit testbench ran on the RTL before the kill-path
rework. Builds 000 and 101 ran on the RTL with the kill-path rework and the
non-cacheable finish change, without the reduced-size parameters of the
stack cache and the data cache. The builds and tests not listed were not
run. In the run of the full build, build 000 was stopped after 3 seeds of
``random_stream`` and the other six builds were not run.

==========================  =====  ======  ======  ======
Run                         Build  Passed  Failed  CPU s
==========================  =====  ======  ======  ======
``random_stream``           111    200     0       1,645
``random_quiet``            111    200     0       759
``snoop_stress``            111    200     0       4,699
``reset_traffic``           111    200     0       1,114
``snoop_burst``             111    200     0       1,543
``forward_bytes``           111    200     0       690
unit testbench, full        unit   200     0       532
unit testbench, reduced     unit   200     0       506
``random_stream``           000    198     2       1,250
``random_quiet``            000    200     0       541
``snoop_stress``            000    199     1       4,872
``reset_traffic``           000    200     0       762
``snoop_burst``             000    200     0       1,172
``forward_bytes``           000    200     0       516
``random_stream``           101    200     0       1,284
``random_quiet``            101    200     0       604
``snoop_stress``, 1 to 43   101    43      0       1,219
==========================  =====  ======  ======  ======

Seeds 58 and 65 of ``random_stream`` on build 000 failed on the L2 model,
which checked the bytes of an AMO in snoop data only from the AMO's commit,
although the AMO writes its line once its start is granted. The model now
stops checking those bytes at the grant, and both seeds pass on builds 000
and 111. Seed 12 of ``snoop_stress`` on build 000 hangs: a grant for the
second line of the oldest uop, a line-crossing load, is never acknowledged.
It runs in ``make test`` as ``snoop_stress+12@000`` and is listed as a known
failure. Build 101 was stopped after seed 43 of ``snoop_stress``, and builds
110, 100, 011, 010 and 001 have not run.

Because the grant of seed 12 is never acknowledged, the L2 never snoops that
line again. The load then issues about 50 times without a result, each
invalidation of its first line replays it, and no uop commits for 5,000
cycles. Section 7 of the Interface Specification and section 1.2 of the
Coherence Protocol document require the acknowledgement only after the line
is installed. The seed passes on build 111. The cause is the fill pick of the
miss-handling unit. Each fill port took the lowest-numbered waiting MSHR, and
while snoops and writeback space held fills back, the low entries kept the
port and a grant in a high entry waited without bound. The full build had the
same unbounded wait, though no hang was seen there. A round-robin pick cleared
the hang in a probe and passed the affected tests, but with it
``recovery_positions`` on build 100 reached one of its recovery positions
twice against the three it requires. The round-robin pick is now in the RTL,
and the seed stays in ``dv/tests/seeds.txt``.

The first complete run, on older RTL, ran ``random_stream`` and
``random_quiet`` on the full build only, and the unit testbench. It gave the
results below.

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

Every failing top-level seed stopped at the testbench check that a claimed
load does not cross a line. In seed 29 of ``random_stream``, the one traced,
sp was last written by a load that the load queue had already marked for
replay, and the claimed load was decoded while that replay was shown. The
block formed its address from the stale sp, as section 4.4 of the Interface
Specification allows, and that address does not cross a line. The check took
the address from the commit log. It now forms the address from the
delivered base when the base's producer has written back. Seed 86 of
``random_stream`` then still failed. There, two ``addi sp`` had passed T2
before the learn of a stale sp from a load later replayed, so sp was PENDING
with a delta, and the claimed load's address was formed from the learned value
plus that delta (sections 4.2 and 4.4 of the Interface Specification). The
check now takes the claimed load's address from the reference model's T2
address, and all 13 seeds pass in ``make test``. The failing top-level seeds run in
``make test`` as ``random_stream+29`` and so on, listed in
``dv/tests/seeds.txt``. The other top-level seeds have not been rerun.

The failing unit seeds stopped on the assertion ``assert_learn_applied`` of
``wd_rvt_checker`` or on an elimination the unit model did not expect. Both
came from the unit testbench, which took a group decoded in the first two
cycles of a test as past T2 at once (an unsigned compare with the cycle count
minus two), so that its writeback could be presented at D+1, before its own
T2. Section 4.3 of the Interface Specification rules that out. After the fix
all 200 seeds pass in both tracking builds, run with the binaries and pass
rule of ``make regress``.

After the fill ports of the miss-handling unit moved to a rotating pick,
``snoop_stress`` and ``random_stream`` ran seeds 1 to 125 on the full build,
on the RTL with that change alone, and all 250 runs passed. Seeds 126 to 200
and build 000 were not run. ``snoop_stress+12@000``, the seed that hung,
passes in ``make test``. The release scope was not run then.

A later run covered ``snoop_stress`` and ``random_stream`` on builds 111 and
000 and the tracker unit testbench, on the RTL of this tree with the
testbench before the core-model change described below. Its results are
listed below. On build 000, ``snoop_stress`` seeds 169 to 200 and every
``random_stream`` seed ran outside ``make regress``, with the same binary,
command and pass rule. The ``random_squash`` rows ran after the change, on
the seeds listed, and the other six builds were not run.

==========================  =====  ======  ======  ======  ======
Run                         Build  Seeds   Passed  Failed  CPU s
==========================  =====  ======  ======  ======  ======
``snoop_stress``            111    1-200   199     1       4,688
``random_stream``           111    1-200   200     0       1,529
``snoop_stress``            000    1-200   200     0       6,635
``random_stream``           000    1-200   199     1       1,149
unit testbench, full        unit   1-200   200     0       489
unit testbench, reduced     unit   1-200   200     0       490
``random_squash``           111    1-100   100     0       925
``random_squash``           000    1-60    59      1       383
==========================  =====  ======  ======  ======  ======

Seed 16 of ``snoop_stress`` on build 111 stopped on ``assert_known_sound`` of
``wd_rvt_checker`` for a0. A wrong-path addi read a1, whose last writer was a
committed load of a doubleword that the second agent had rewritten, and the
core model computed the addi from the commit-log value instead of the value
the load had delivered. Section 4.4 of the Interface Specification requires
the delivered value, so the tracker learned a value that the shadow register
file could not give. The core model now keeps a committed load's delivered
value in its register, and the seed passes on builds 111 and 000.

Seed 52 of ``random_stream`` on build 000 stops on ``a_atomic_done_in_hold``
of ``wd_mhu_checker``. An amoadd.d to a line held in S sends its GetM with the
S hint after its start grant, the line is granted in M and installed, the
wake and the snoop hold start in the cycle after the install, and the atomic
has not completed 32 cycles later, against section 7 of the Interface
Specification. Seed 40 of ``random_squash`` on build 000 stops on the same
assertion after the same sequence. Both seeds run in ``make test`` from
``dv/tests/seeds.txt``. Both pass on the RTL with the reworked snoop hold
register of section 7.1 of the Interface Specification (one register passed
from the install hold to the LR lookup and the reservation), with the
commit-in-result-cycle mode off as in the failing runs. The cause in the
earlier RTL was not isolated, so the rework is not shown to have removed it.

``snoop_stress`` and ``random_stream`` ran seeds 1 to 200 again on build 000
at commit ea047a9, which holds the reworked snoop hold register and the
held store pipe, with ``REGRESS_BUILDS=000`` and two runs at once beside a
layout. Every one of the 400 runs passed (``snoop_stress`` 3,154 CPU s,
``random_stream`` 713 CPU s).

``random_system`` runs in the suite of ``run.sh`` on all eight builds at its
default length of 1,200 calls (section 2.1), and in ``make regress`` with
the other random tests. The length was set from run time alone, so that
one run takes about 60 s of the 300 s ``TEST_TIMEOUT`` of ``run.sh``, from
runs of the default seed on build 111 at 500 and 1,000 calls (26 s and 50 s
of wall time, both passed). Before the sweeps of section 2.1, its default
seed was run with ``dv/tb/run.sh`` on each build, one build at a time, with
the binaries built
at the suite's options (``OPT_FAST=-O1``) on a machine at a load average of 8
to 16. It passed on every build, drew all 47 kinds of system uop, and took
the times below. The eight runs add about 450 CPU seconds to ``make test``. A
binary built at ``OPT_FAST=-O0`` ran the default seed of build 111 in 310 s
(it passed when run alone without the limit, after a run under ``run.sh``
timed out at 300 s), so the test fits ``TEST_TIMEOUT`` only at the suite's
optimization.

=====  =========  ========
Build  Wall time  CPU time
=====  =========  ========
111    61.3 s     60.6 s
110    64.8 s     63.8 s
101    53.4 s     52.9 s
100    51.8 s     51.3 s
011    71.3 s     69.0 s
010    63.2 s     62.1 s
001    53.3 s     51.7 s
000    42.9 s     42.5 s
=====  =========  ========

On each build the default seed judged 283 LR results, 2 LR access faults
and 262 SC outcomes, of which 204 to 207 had to succeed, 52 to 55 had to
fail and 2 or 3 could take either outcome. It checked 562 exceptions and
reached 503 to 550 L2 error answers, 364 to 460 snoops before a grant (50 to
80 of them on upgrades) and 325 to 395 upgrade races. The worst snoop answer
took 6 cycles.

Seeds 1 to 10 were then run on builds 111 and 000 with ``dv/tb/run.sh``, two
at a time beside a testbench build, with the results below. Every run drew
all 47 kinds. Over the 20 runs the judge checked 5,452 LR results and 82 LR
access faults, and 5,414 SC outcomes, of which 4,175 had to succeed, 1,165
had to fail and 74 could take either outcome. No SC took an access fault.

=================  =====  =====  ======  ======  ==========  ===============
Run                Build  Seeds  Passed  Failed  Wall time   CPU time
=================  =====  =====  ======  ======  ==========  ===============
``random_system``  111    1-10   10      0       64-105 s    57-69 s, 624 s
``random_system``  000    1-10   10      0       63-95 s     43-49 s, 458 s
=================  =====  =====  ======  ======  ==========  ===============

The runs above were made before the sweeps of section 2.1 were added. None
of them evicted a line, so the eviction rule of the judge was not reached.

With the sweeps, the default seed was run on each build with
``dv/tb/run.sh``, one build at a time, at ``OPT_FAST=-O1`` on a machine
that also ran a layout (load average 7 to 20). Builds 111 and 000 ran three
tests at once with the suite of section 2.1, and the other builds ran alone.
Every run passed and drew all 50 kinds, with the figures below. The
evictions are the PutM messages and eviction notices seen, and the SC
outcomes are those an eviction of the reserved line decided (section 2.1).
Moves and stack-side evictions are 0 on builds without the stack cache.

=====  =========  ========  =========  ==========  ==========  ==========  ==========
Build  Wall time  CPU time  Evictions  PutM        Lock lines  SC decided  Stack side
=====  =========  ========  =========  ==========  ==========  ==========  ==========
111    95.8 s     79.4 s    1,421      208         92          24          263
110    85.2 s     84.4 s    1,457      204         87          22          283
101    63.6 s     63.0 s    1,226      175         88          24          0
100    59.0 s     58.4 s    1,262      185         99          26          0
011    74.1 s     73.4 s    1,405      169         85          22          281
010    72.8 s     72.3 s    1,404      202         89          24          262
001    52.7 s     52.2 s    1,277      172         98          26          0
000    68.8 s     52.6 s    1,227      160         92          27          0
=====  =========  ========  =========  ==========  ==========  ==========  ==========

On the four builds with the stack cache the default seed moved lines
between the caches 11,978 to 12,357 times, as steering implies. Alone on the machine beside one
testbench build, the default seed of build 111 took 68.6 s and 73.0 s, at
a load average of 5 it took 70.9 s (70.4 CPU s), and
the copy with PB7 below, whose run takes the same course, 70.7 s,
against 59.7 s for the run without the sweeps. The sweeps and the port monitor
therefore add about 15 to 25 % to a run. The 95.8 s of build 111 and the
85.2 s of build 110 were taken under load and exceed or approach the 90 s
that the run may take.

Seeds 1 to 10 were then run on builds 111 and 000, three at a time, with the
results below. Every run drew all 50 kinds.

=================  =====  =====  ======  ======  =========  =========  ===========  ==========
Run                Build  Seeds  Passed  Failed  Wall time  CPU time   Evictions    SC decided
=================  =====  =====  ======  ======  =========  =========  ===========  ==========
``random_system``  111    1-10   9       1       76-94 s    70-85 s    1,096-1,362  12-22
``random_system``  000    1-10   10      0       53-76 s    49-56 s    833-1,120    11-26
=================  =====  =====  ======  ======  =========  =========  ===========  ==========

Seed 9 of build 111 stopped in cycle 6047 on ``a_atomic_done_in_hold`` of
``wd_mhu_checker``, in the first call of the program, before any sweep. An
amoadd.d to heap address 0x80020fb0 (trace record 1805) sends GetM for its
line, which is granted in M in cycle 6007 and installed, and 32 cycles after
the install the atomic has not completed (Interface Specification, section
7.1, install hold). Meanwhile two younger loads are replayed in every cycle,
an ld of gp + 16 (record 1853) from cycle 6012 and an ld through a heap
pointer (record 1819) from cycle 6029. The seed is listed in
``dv/tests/seeds.txt``. A trace isolated
the cause. The atomic's read waited on the data cache's shared
pipe from cycle 6018 to 6041, first behind a fill and then behind three
snoops and eight MSHR lookups of stack-cache misses, because coherence
requests take the pipe ahead of an atomic in every cycle and each lookup
holds the banks for two cycles. ``amo_lookup_flood`` rebuilds the case with
23 amoadd.d rounds, each followed by a load of its line, a load of the next
line and 24 loads of lines that have left the stack cache, released 8 to 96
cycles after the atomic. Before the data cache gave a refused atomic the
next cycle of its shared pipe, it stopped on ``a_atomic_done_in_hold`` on the
four builds with the stack cache. That rule alone stopped ``random_system`` on
``a_held_not_dc_victim``: an LR entered the atomic engine in the cycle a fill
chose its line as a dirty victim, and the victim was reported after the LR's
hold had started. The data cache now also starts no fill while the engine
holds an atomic or from an atomic's install until the engine takes it, never
picks the line of the atomic in the engine as a victim, and makes a fill whose
dirty victim is the line of an LR in the engine choose again
(Microarchitecture document, section 4.4). With these rules
``amo_lookup_flood`` passes on builds 111, 110, 011 and 000 (worst 14 cycles
from the acknowledgement, bound 31) and ``random_system``,
``random_system+9`` and ``random_system_slow_walk`` pass on 111, 011 and 000,
run with ``dv/tb/run.sh``.

The runs below used the earlier length of 100 calls. They used
``dv/tb/run.sh`` with the binaries built at ``OPT_FAST=-O0``, one build at a
time, on a machine at a load average of about 20. A run that passed the
300 s limit of ``run.sh`` has no verdict and is counted as timed out, not as
passed. Seeds of build 111 that timed out were run again alone with a limit
of 1,200 s, and their verdicts are in the last column. No run failed a
check. At that length the default seed draws 40 of the 47 kinds.

=================  =====  =============  ======  ======  =========  =============
Run                Build  Seeds          Passed  Failed  Timed out  Run again
=================  =====  =============  ======  ======  =========  =============
``random_system``  111    default        1       0       0
``random_system``  111    1-30           25      0       5          all 5 pass
``random_system``  000    default, 1-30  28      0       3          all 3 pass
``random_system``  110    4              1       0       0
``random_system``  110    default, 1-2   0       0       3
=================  =====  =============  ======  ======  =========  =============

So every seed from 1 to 30 of builds 111 and 000 passed at 100 calls with
the corrected L2 model.

A first run, with an L2 model that checked only the head of its response
queue against the snoops ordered ahead of a grant, failed seeds 4 and 16 on
build 111 and seed 4 on build 110. When one held grant moved back, the next
grant at the head was offered while the invalidation of its own line still
waited, so the L2 snooped a line between its grant and the acknowledgement,
which section 7 of the Interface Specification rules out. The model now
checks every grant that comes to the head. Both seeds pass with it, and no
failure of that run came from the block. In the same run, build 000 passed seeds 1 to 30, builds
101 and 100 seeds 1 to 10, build 011 seeds 1 to 4 before the run was
stopped, and builds 111, 000, 110, 101, 100, 011 and 010 their default
seed. Build 001 was not built.

In that first run the judge checked, over 29 full-build seeds that ran to
their end, 591 LR results and 667 SC outcomes: 441 SCs had to succeed, 212
had to fail and 14 could take either outcome, and 3 SCs and 83 LRs took an
access fault after an L2 error on their line. The runs reached 1,400 L2
error answers, 1,305 snoops before a grant (162 of them on upgrades), 756
upgrade races at the channel and every AMO function at both widths (42 to 80
of each). No run evicted a lock line, so the eviction rule of the judge was
not reached.

The checks of ``random_system`` were run on copies of the RTL with faults
planted by hand. These are deliberate test bugs. Each was applied to a copy
of ``rtl/`` in the build folder and built with ``RTL_DIR`` on build 111, and
the product RTL does not contain them. The changes are listed below, with
files under ``rtl/`` and lines as numbered in this tree.

===  ===================  ========  ================================================================================  ==================================================
ID   File                 Lines     Old text                                                                          New text
===  ===================  ========  ================================================================================  ==================================================
PB1  ``dc/wd_dc_amo.sv``  227       ``res_clear = (sh_amo_snoop_inv.valid && (sh_amo_snoop_inv.line == res_line))``   ``res_clear = 1'b0``
PB2  ``dc/wd_dc_amo.sv``  230       ``if (mhu_dc_inval[port].valid && (mhu_dc_inval[port].line == res_line)) begin``  ``if (1'b0) begin``
PB3  ``dc/wd_dc_amo.sv``  227, 230  both lines as in PB1 and PB2                                                      as PB1 and PB2
PB4  ``dc/wd_dc_amo.sv``  96        ``AMO_ADD:  value = old_value + operand;``                                        ``AMO_ADD:  value = old_value + operand + 64'd1;``
===  ===================  ========  ================================================================================  ==================================================

PB1 to PB3 keep the reservation of an LR across an accepted snoop
invalidation of its line, PB1 on the snoop term of the clear, PB2 on the
invalidations reported by the miss-handling unit, and PB3 on both. PB4 adds
one to the value that amoadd writes. The results are listed below.

====  ============  ======  ===========================================================================
ID    Seeds         Result  First failure
====  ============  ======  ===========================================================================
PB1   default, 1-4  passed  none, and the LR and SC counts of the default seed equal those of the
                            unmodified RTL
PB2   default       passed  none
PB3   default       failed  cycle 66527, ``judge: SC succeeded without a reservation of its line
                            (reservation 0 on line 00fe002483 from record 23175)``, an sc.d decoded in
                            cycle 66330, and a second such SC in cycle 187096
PB4   default       failed  cycle 3889, ``result: data 000000004557e720, expected 000000004557e71f``,
                            an ld of an AMO word one above the model's value, then 688 more errors
====  ============  ======  ===========================================================================

So the judge fails an SC that succeeds after an accepted invalidation
cleared its reservation, and the reference model fails a wrong AMO result.
Either term of the clear alone was enough for every SC of these runs, so
PB1 and PB2 survive them. Whether the two terms are ever apart was not
checked, because it needs a reading of the RTL.

After the sweeps of section 2.1 were added, four more faults were planted
in the same way, again as deliberate test bugs on copies of ``rtl/`` in the
build folder, and the default seed of build 111 was run on each. The changes
are listed below.

====  =====================  =====  ==================================================================  ======================================
ID    File                   Line   Old text                                                            New text
====  =====================  =====  ==================================================================  ======================================
PB5   ``mhu/wd_mhu_wb.sv``   343    ``data_q[idx] <= dc_wb_victim.data;``                               ``data_q[idx] <= data_q[idx];``
PB6   ``mhu/wd_mhu_wb.sv``   297    ``entry_d[dc_slot_q].dirty = (dc_wb_victim.state == MESI_M);``      ``entry_d[dc_slot_q].dirty = 1'b0;``
PB7   ``dc/wd_dc_amo.sv``    228    ``|| (sh_amo_evict.valid && (sh_amo_evict.line == res_line));``     ``|| 1'b0;``
PB8   ``dc/wd_dc_amo.sv``    228,   as PB7 and PB2                                                      as PB7 and PB2
                             230
====  =====================  =====  ==================================================================  ======================================

PB5 leaves the data of a data-cache victim out of its writeback entry, so a
PutM carries the stale data of the entry's previous victim. PB6 sends every
data-cache victim as an eviction notice, dirty or not. PB7 keeps the
reservation across an eviction of its line, and PB8 also across the
invalidations that the miss-handling unit reports. The results are listed
below.

====  =====  ======  =============================================================================
ID    Seed   Result  First failure
====  =====  ======  =============================================================================
PB5   dflt   failed  cycle 7238, ``l2: PutM of line 00fe002c41: 64 bytes hold no legal value``,
                     a sweep line, then a load of a sweep line in cycle 11006 returning 0 where
                     the reference model expects the stored value (618 errors)
PB6   dflt   failed  cycle 7237, ``l2: clean eviction notice for line 00fe002c41 held in M``,
                     then the same for lock line 00fe002482 (346 errors)
PB7   dflt   passed  none, and every figure of the run, evictions and SC outcomes included,
                     equals that of the unmodified RTL
PB8   dflt   failed  cycle 26167, ``judge: SC succeeded without a reservation of its line``,
                     an sc.w of an LR, sweep and SC round on lock line 00fe002480, whose
                     line left by a PutM in cycle 25965 after the SC's upgrade grant and
                     before the grant it performed on (22 errors)
====  =====  ======  =============================================================================

So ``random_system`` now fails a PutM with stale data and a dirty line sent
as a notice, neither of which its runs could reach before the sweeps, since
they evicted nothing. The eviction term of the reservation clear alone is not
caught: the run takes the same course without it, so on the evictions of these
runs the reservation is also cleared another way. With the invalidation
report of the miss-handling unit gone as well (PB8) the run fails on an
eviction, so that report is the other way, and the judge's eviction rule
catches a reservation kept across an eviction.

2.4 Measured targets
--------------------

The targets of the requirements are measured by the tests below. Each test
judges its target on the full build only, and the other builds print their
figures without a pass mark.

=====================================  ==========================  ===============================
Target                                 Test                        ``MEASURE`` lines
=====================================  ==========================  ===============================
sp-based loads resolved early, at      ``programs_measure``        ``sp_loads_resolved_pct``
least 90 %
all loads resolved early, at least     ``programs_measure``        ``all_loads_resolved_pct``
55 %
early stack-cache hit data by D+6      ``early_stack_d6``          none, every hit is checked
2 back-end loads, 1 store and 2        ``throughput``,             ``throughput_*``,
early loads a cycle, decode not        ``sustained_throughput``    ``sustained_*``
stalled
snoop answered within 8 cycles         ``snoop_burst``             ``snoop_latency_max``
of its acceptance
snoop answered within 8 cycles of      ``snoop_burst_offer``,      ``*_offer_latency_max_other``
its offer, unless held (section 2.5)   ``snoop_stress_offer``
=====================================  ==========================  ===============================

A load is resolved early when its address is known at T2, and it is claimed
when the block owns its execution from D+4. The programs count both, print
the misses and drops of each by cause, and give the share of resolved loads
that are claimed as ``loads_claimed_pct``. Measured on the full build, 100.0 %
of the sp-based loads and 73.2 % of all loads were resolved early, and
28.9 % of the resolved loads were claimed.

The target of 2 back-end loads, 1 store and 2 early loads a cycle without
stalling decode is judged port by port (Interface Specification, section
5.4). The mix is five memory uops a cycle against a four-wide decode, so it
cannot be offered in every cycle. ``throughput`` releases a backlog of
back-end loads and stores while decode streams groups with two claimable
sp-based loads, and counts the cycles of those bursts in which an issue port
is not ready or decode is stalled. ``sustained_throughput`` offers each port
over a 2,000-cycle window whenever decode width and queue occupancy allow,
the back-end ports from a pre-filled pool of decoded loads and stores, and
the block must accept every offer. Measured on the full build,
``throughput`` saw no ready-low and no decode-stall cycle in 120 burst
cycles. ``sustained_throughput`` saw no refusal, and 1.34 back-end loads,
0.67 stores and 1.99 early loads a cycle, with the full mix offered in
33.7 % of the cycles and in at most 8 cycles in a row. Its one fixed
stimulus peaks at 23 of the 28 store-queue entries, so it does not reach the
disambiguator overflow rule of the Interface Specification, which
``fed_overflow_rule`` reaches.

``snoop_burst`` answered 1,029 snoops, the slowest in 6 cycles from its
acceptance. Section 2.5 gives the wait of the same snoops from their offer.
``dcache_hit_latency`` saw every data-cache hit return 4 cycles after issue
(``dc_hit_latency_min`` and ``dc_hit_latency_max``). ``migration_progress``
alternates sp-based and other accesses to one line and checks each round
against 400 cycles, the sum of the latencies that the Interface Specification
and the testbench allow, rounded up. Its slowest round took 170 cycles.

``programs_measure`` also prints the traffic of the two largest programs at
the L2 port. The counts measured on the full build are listed below. The
secondary-miss and migration counts that the test prints with them are
estimates made by the testbench from the L2 port and the steering of each
access, since the block has no counters for them.

=================  ======  ======  ======  ================
Program            GetS    GetM    PutM    Clean evictions
=================  ======  ======  ======  ================
``wd_streams_O2``  790     1,029   849     455
``wd_deep_O2``     510     1,672   1,814   188
=================  ======  ======  ======  ================

2.5 Snoop wait from the offer
-----------------------------

The Interface Specification (section 7) counts the 8-cycle answer bound from
the acceptance of a snoop. The L2 model also measures every snoop from its
offer, which is the wait the L2 sees. A snoop's offer is the first cycle in
which the snoop channel carries it. A snoop queued in the L2 behind another
is offered in the first cycle in which the channel carries a snoop and, at
the earliest, in the cycle after the offer of the snoop ahead of it, because
the channel carries one offer a cycle. The wait ends in the cycle in which
the last beat of its answer is taken. The cycles listed below are not
counted.

- A cycle before acceptance in which the L2 offers no snoop (the L2 model
  offers none for a line between a grant and its acknowledgement).
- A cycle before acceptance in which two accepted snoops are unanswered,
  which is the capacity that section 7 gives the L1.
- A cycle in which the L2 holds ``l2_lsu_srsp_ready`` low.

A snoop accepted in the cycle of its offer therefore has the same wait from
the offer as from its acceptance.

Each snoop is classed as held or other. A snoop is held when it is refused,
with fewer than two accepted snoops open, in a cycle in which a hold of its
own line is possible, or when it is queued behind such a snoop in the cycle
of that refusal. The testbench cannot see the holds, so it takes a hold of a
line as possible over the spans below. Each span covers the holds of
section 7.1 that its uop can cause, save a load install hold that would
start after its load is gone.

- A load, from the cycle its issue is taken or it is claimed, until two
  cycles after its result or its squash.
- An AMO or SC, from its start grant until two cycles after its completion.
- An LR, from its start grant until LRSC_HOLD (64) plus two cycles after its
  completion.

The two cycles cover the end of a hold in the cycle after its end event and
the registered match of the load install holds. A snoop refused only in the
first cycle of its offer because some other line is held for a load
(section 7.1) is not classed held, nor are the snoops behind it, so the rule
errs towards other. ``snoop_burst`` and ``snoop_stress`` have no atomics, so
only their loads can hold a line.

``snoop_burst`` and ``snoop_stress`` fail when any other snoop is answered
more than 8 counted cycles after its offer, on the default seed in
``make test`` and on every seed in ``make regress``. Each such snoop is
named with its kind, line, offer, acceptance and answer cycles, and the
number of its refused cycles with fewer than two snoops open, and of those
the cycles in which a grant had not yet been acknowledged, an eviction was
offered, one snoop was open or a hold of its line was possible. These
tests, ``random_stream``, ``random_system``, ``load_progress`` and
``lrsc_progress`` print the figures as ``<test>_offer_latency_max_other``,
``<test>_offer_latency_max_held``, ``<test>_offer_snoops_other`` and
``<test>_offer_snoops_held``.

``snoop_behind_hold`` checks the wait of a snoop queued behind a held one.
In each of four rounds an LR reserves a line, and two cycles after the LR
completes the L2 offers an invalidation of that line with a snoop of
another line held by this L1 queued right behind it. A multiply whose
writeback is set 15, 25, 35 or 45 cycles after the LR's completion keeps
the SC from starting, so the reservation hold refuses the first snoop for
that long. The first snoop must not be accepted before the SC's start grant,
both snoops must be classed held, and the snoop behind must be answered
within 136 counted cycles of its offer. These are the 128 cycles of the
shared hold register (section 7.1) and the 8-cycle answer bound.

The figures of the default seeds are listed below, as ``dv/tb/run.sh``
runs them in ``make test``, with snoops accepted beside the fills of other
lines (Interface Specification, section 7). Each row gives the number of
other snoops, the slowest of them in counted cycles from its offer, how many
took more than 8, and the number and slowest of the held snoops. Every snoop
of these two tests was answered within 6 cycles of its acceptance.

==================  =====  ======  =====  ======  =====  =====
Test                Build  Other   Worst  Over 8  Held   Worst
==================  =====  ======  =====  ======  =====  =====
``snoop_burst``     111    1,211   11     6       11     13
``snoop_burst``     110    1,164   10     5       12     9
``snoop_burst``     101    1,171   9      3       5      16
``snoop_burst``     100    1,034   9      2       1      5
``snoop_burst``     011    1,174   10     7       14     17
``snoop_burst``     010    1,193   14     5       8      13
``snoop_burst``     001    1,144   9      3       5      8
``snoop_burst``     000    1,121   9      6       4      9
``snoop_stress``    111    6,594   9      1       1,152  20
``snoop_stress``    110    7,096   8      0       1,167  23
``snoop_stress``    101    8,331   8      0       1,022  19
``snoop_stress``    100    8,337   8      0       993    17
``snoop_stress``    011    6,617   10     3       1,139  23
``snoop_stress``    010    6,868   8      0       1,158  23
``snoop_stress``    001    8,764   8      0       1,037  18
``snoop_stress``    000    8,934   8      0       1,042  18
==================  =====  ======  =====  ======  =====  =====

The judge of the figure runs in ``snoop_burst_offer`` and
``snoop_stress_offer``, which repeat the stimulus of ``snoop_burst`` and
``snoop_stress``. ``snoop_burst_offer`` fails on all eight builds and
``snoop_stress_offer`` on 111 and 011, and those runs are listed as known
failures. ``snoop_burst`` and ``snoop_stress`` print the figure without
judging it, so that their answer bound from acceptance and their data checks
keep guarding the suite.

The acceptance rule is asserted in every test. The miss-handling checker
requires that no snoop of a line on a fill port is accepted
(``a_no_snoop_of_fill_line``), that a snoop with a free slot, no hold, no
eviction due, no fill of its own line and both coherence ports ready is
accepted whatever other fills are on the ports
(``a_snoop_taken_beside_fills``), that no fill starts while a snoop is
accepted or has a lookup outstanding, and that no victim reported while a
snoop of its line is open is sent before that answer
(``a_victim_behind_answer``). The data-cache checker requires that no fill
bank step meets a coherence read in S2 or S3 and that no coherence request
names the line of the fill in flight.

Before snoops were accepted beside fills, snoop ready was low while any fill
was offered or in flight, and the slowest other snoop took 11 to 45 counted
cycles on the eight builds (31 and 32 on 111). A trace of the snoop
pipeline, bound into a test build of 111 and 000 and not kept, classed each
refused cycle of every late snoop by the first cause that held in it: a fill
in flight or offered on either port, the eviction bound, a busy coherence
port or a hold. The cause with the most refused cycles is listed below.

=====================  =====  ====  ===============  ==============  ==========
Test                   Build  Late  Fill in flight   Busy coherence  No refusal
                                    or offered       port
=====================  =====  ====  ===============  ==============  ==========
``snoop_burst``        111    357   346              10              1
``snoop_burst``        000    295   286              9               0
``snoop_stress``       111    458   458              0               0
``snoop_stress``       000    329   329              0               0
=====================  =====  ====  ===============  ==============  ==========

On 000 a data-cache fill in flight made up 1,231 of the 1,648 refused cycles
of the late snoops of ``snoop_burst`` and 1,326 of the 1,721 of
``snoop_stress``. The eviction bound refused none of them on either build.

With snoops accepted beside fills, the late snoops of ``snoop_burst`` wait
behind the snoops of their own burst of five while both slots turn over
ahead of them. Each turnover costs them the cycle in which the snoop ahead
is accepted, and a refused cycle more when the data cache's coherence port
is busy with a lookup taken in the cycle before. On 111 the trace found a
busy coherence port as the only refusal of 4 of the 6 late snoops, and the
other 2 were never refused. The late snoops of ``snoop_stress`` on 111 and
011 were snoops of stack lines refused for 3 to 7 cycles with no hold
possible. On 111 the trace showed the one late snoop refused while its own
line's migration fill was on the port, and was then answered 9 counted
cycles after its offer. On 010 one snoop of a stack line in ``snoop_burst``
was refused for 6 cycles in the same way and answered after 14, which that
run did not trace. The judge classes both kinds as other, because neither a
migration nor a slot turnover shows at the L2 port as a possible hold.

The other tests that print the figures gave the results below on builds
111 and 000. They do not judge them.

=====================  =====  =====  =====  ======  =====  =====
Test                   Build  Other  Worst  Over 8  Held   Worst
=====================  =====  =====  =====  ======  =====  =====
``random_stream``      111    447    7      0       8      15
``random_stream``      000    443    7      0       8      9
``random_system``      111    6,093  8      0       304    51
``random_system``      000    5,914  8      0       107    48
``load_progress``      111    0      none   0       334    46
``load_progress``      000    7      11     6       235    56
``lrsc_progress``      111    2      4      0       52     35
``lrsc_progress``      000    2      6      0       52     31
=====================  =====  =====  =====  ======  =====  =====

``snoop_behind_hold`` passed on all eight builds. Its snoops behind the
reserved line were answered at most 46 to 53 counted cycles after their
offer (``snoop_behind_hold_offer_latency_max_behind``), and the held
snoops ahead of them at most 45 to 52. With snoops accepted beside fills it
was run on 111, 110, 101 and 000 only, where it passed with at most 46 to
51 cycles for both.

2.6 Open points and limits
--------------------------

The Interface Specification does not yet settle the points below. Where the
reference model takes a reading of its own, the list gives it.

- the reservation address of an LR when two virtual lines map to one
  physical line (the model keeps it by virtual line)
- whether elimination of a jalr link removes only the rd write
- the bounds of the sfence.vma hold-off at its first and last cycles
- address bits 63 to 44 in Bare mode, and satp modes other than Bare, Sv39
  and Sv48
- a non-cacheable load that is misaligned within a line
- the earliest walk response
- a writeback after its uop commits
- when ``core_lsu_sys`` may change relative to a flush
- how snoops see a misaligned store that crosses a line
- whether a flush in the cycle of a start grant is allowed (section 3.6
  forbids one after the grant), so no test raises one there

No test checks that a non-cacheable load that crosses a line raises a load
access fault.

The core model counts an LR as a store when it checks the claim rules, and
the block claims a load of the word of an older LR still in flight. The
claim conditions (Interface Specification, section 5.2) name stores only, so
it is not settled which one is right, and the ``killmeet`` tests give the
loads after an LR or SC a late base. Claim condition 9 is read as a state of
the D+4 cycle (section 2.1, ``fed_overflow_rule``). The RTL and the test
agree on it, but the section does not say so.

The behaviours below were seen in the tests and cost performance only.

- A claimed load waiting in the early-issue queue counts as performed from
  its claim, so an invalidation before its read marks it and it may be
  replayed when it did not need to be. No loop was seen.
- A load squashed in a cycle still makes that cycle's cache, DTLB and
  forwarding requests, so it can start a page walk or move a line to the
  other cache. About 4 to 6 walks a run of the recovery tests start within 2
  cycles after a recovery for a page that only squashed loads wanted. The
  one-cycle settled report to the MHU for such a read relies on the caches
  presenting a load miss exactly one cycle after the E3 request, which the
  data-cache and stack-cache checkers assert.

The testbench has the limits below.

- The core model dates when the load queue saw a snoop invalidation from the
  first replay of a load of that line, skipping loads that an older
  overlapping store could replay. A store-load replay that the model cannot
  attribute to a store could still date an invalidation too early.
- The second agent of the L2 model writes data only into doublewords the
  programs never store, and reads only into registers that are dead, so that
  the traces stay valid.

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
tracker,      the same, with chains      as above with two uops  bounded, depth   ``wd_rvt_checker``
two uops      inside a group             a group and 4 tags      8 (abc bmc3)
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
names it and exits non-zero. ``make formal-pair`` runs the two-uop tracker
tasks ``pair`` and ``pair_reach`` outside CI, with a limit of 1,200 s. On a
machine at a load of about 15 on its 8 cores, ``pair`` passed in 264 s and
``pair_reach`` in 23 s. The times measured by ``make formal`` are given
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

Task ``pair`` gives the tracker harness two uops a group, so the second slot
can read the rd of the first and a chain inside a group is proved. Valid slots
are kept contiguous from slot 0. Its other sizes are those of task ``ci``
except the ROB tags, which are cut from 8 to 4. With 8 tags, abc bmc3 finished
depth 6 in 22 s of solver time and did not finish depth 7 in the next nine
and a half minutes, and smtbmc boolector finished depth 5 and not depth 6 in
the seven minutes it was given. With 4 tags, abc bmc3 finished depth 7 in 64 s
and depth 8 in 254 s of solver time, and depth 9 did not finish before the
run was stopped at ten minutes. These runs shared a machine kept at a load of
about 15 on its 8 cores. The task is therefore
bounded at depth 8, a reset cycle and seven cycles of traffic. A group decoded
in the first cycle after reset reaches T2 two cycles later, and learns,
checkpoint writes and recoveries can meet it in the four cycles after that.
The depth does not reach a recovery at D+7 of a branch decoded after reset,
which is the earliest recovery the Interface Specification allows. The harness
lets a recovery follow from the cycle after the branch's T2, which is earlier,
so recoveries are still checked within the bound. With 4 tags a tag can be
reused within the bound, although no cover shows it. Task ``pair_reach`` (cover, smtbmc
boolector, depth 6) reaches, in step 3, an addi that reads the rd of the slot
before it and is eliminated at T2, which shows that the bound covers a chain.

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

3.3 Protocol models
-------------------

``make model`` runs the two Rumur models of the Coherence Protocol document
(section 3) in their six configurations, with Debian's ``rumur`` package. A
run fails on any error, on output without the final result and past its
limit of 300 s (``MODEL_TIME_LIMIT``). All six configurations pass, the
largest with 2,367,733 states, in 7 minutes 42 seconds for the six on two
threads. In the last run the six passed again in 18 minutes,
beside a layout in detailed routing, with ``pipe_bound`` the longest at
284 s, so the target may time out under load.
``dv/protocol/run.sh <dir> faults`` reverts each of nine protocol switches in
turn, and each of the nine runs reports an error, also in the run beside
the layout. The pipeline model's
``VICTIM_AFTER_ANSWER`` switch is not reverted there, because that model keeps
the order without it (Coherence Protocol document, section 3).

4. Code coverage
================

4.1 Method
----------

The test builds are compiled with Verilator line coverage and user coverage,
so ``make test`` and ``make coverage`` share one build of each combination,
and every test run writes its own coverage file. Line coverage is turned off
in the files of the testbench, the model and the checkers by
``dv/checkers/wd_coverage.vlt``, because the target reads the counters of
``rtl/`` only. The cover points of the checkers are kept. ``make coverage`` takes
every test of the runner's default suite, the list that ``make test`` runs,
with its seed tests (or only the tests of the builds named on its command line
or in ``COVERAGE_COMBOS``), reuses the file of each
test that ``make test`` left behind when it is newer than an up-to-date test
binary, runs the other tests, and merges the files of all tests and builds. A
line is a source line of ``rtl/`` that holds a statement, and it is covered
when any instance executed it. A branch is one arm of an ``if``, ``else`` or
``case`` item. Both are counted per unit (one directory of ``rtl/``), and
every unit must reach 90 % of its lines and 90 % of its branches.

The target prints one table, with the lines and branches of every unit and
the hit count of every cover point, and writes the uncovered lines and the
exclusions to ``coverage/report.txt`` in the build folder. It fails when a
unit is below 90 % of its lines or branches, when a cover point is never hit,
when a test wrote no coverage file, and when an exclusion no longer matches
the source line it names. A run listed in ``dv/tests/known_failures.txt``
that stopped without a coverage file is reported and does not fail the
target. ``make test`` judges whether it failed for its listed reason.

An exclusion is allowed only for code that cannot be reached. Each one is
listed in ``dv/coverage/exclusions.tsv`` with the text of its first line and
the reason. All but one are default arms of a ``case`` whose listed items
cover every value the selector can take. The other is the commit buffer's
handling of a drain response that names an MSHR woken in the same or the
previous cycle, which the MHU never gives (section 4.2). The tracker unit
testbench is not instrumented, so its runs do not count.

Every test run of the target has the limit ``TEST_TIMEOUT`` of the runner,
300 s by default. On a loaded machine the limit must be raised, because
``programs`` ran past it once while the load average was above 20.

4.2 Results
-----------

In the clean-clone run of ``make ci`` of section 6, ``make coverage`` merged
496 runs, the 62 tests on all eight builds. Every unit reached 100 % of its
lines and branches with the exclusions of ``dv/coverage/exclusions.tsv``,
except the stack cache's lines at 99.0 % (101 of 102). The uncovered line is
the header of the parameterized type class in the stack cache's package,
which holds no statement.

The figures below were measured earlier by ``make coverage`` with
``COVERAGE_COMBOS="111 110 011"`` over the 57 tests of the suite, and the
report was computed again from the same coverage files with the exclusions of
the current ``dv/coverage/exclusions.tsv``. The run took its test binaries
from the tree before the tests ``drain_on_fill`` and ``atomic_on_fill`` were
added, so they are not in the figures. Builds 101, 100, 010, 001 and 000 have
not been run through it. Every unit meets the target in the full build alone
and in the merge, and the merge of build 011 adds the tracker lines that only
the reduced tracking builds reach (loads on an untracked base).

The figures are listed below, for the full build alone and for the three
builds merged.

========  ==================  ==================  ==================  ==================
Unit      Lines, 111          Branches, 111       Lines, merged       Branches, merged
========  ==================  ==================  ==================  ==================
ckpt      25 / 25, 100.0 %    4 / 4, 100.0 %      25 / 25, 100.0 %    4 / 4, 100.0 %
common    4 / 4, 100.0 %      none                4 / 4, 100.0 %      none
dc        268 / 268, 100.0 %  47 / 47, 100.0 %    268 / 268, 100.0 %  47 / 47, 100.0 %
dtlb      127 / 127, 100.0 %  21 / 21, 100.0 %    127 / 127, 100.0 %  21 / 21, 100.0 %
eau       311 / 311, 100.0 %  23 / 23, 100.0 %    314 / 314, 100.0 %  23 / 23, 100.0 %
fed       75 / 75, 100.0 %    8 / 8, 100.0 %      75 / 75, 100.0 %    8 / 8, 100.0 %
lq        448 / 448, 100.0 %  43 / 43, 100.0 %    448 / 448, 100.0 %  43 / 43, 100.0 %
mhu       357 / 357, 100.0 %  31 / 31, 100.0 %    357 / 357, 100.0 %  31 / 31, 100.0 %
regs      33 / 33, 100.0 %    10 / 10, 100.0 %    33 / 33, 100.0 %    10 / 10, 100.0 %
rvt       302 / 305, 99.0 %   41 / 43, 95.3 %     305 / 305, 100.0 %  43 / 43, 100.0 %
sc        92 / 92, 100.0 %    7 / 7, 100.0 %      92 / 92, 100.0 %    7 / 7, 100.0 %
sq        362 / 372, 97.3 %   46 / 50, 92.0 %     362 / 372, 97.3 %   46 / 50, 92.0 %
top       15 / 15, 100.0 %    none                15 / 15, 100.0 %    none
========  ==================  ==================  ==================  ==================

The lines and branches that were still open in that run are listed below.

===============================  ===========  =============================================
File                             Lines        Missing stimulus
===============================  ===========  =============================================
``rtl/sq/wd_sq_atomic.sv``       204-208      an atomic whose miss joins an MSHR in the
                                              cycle that MSHR wakes, with or without an
                                              L2 error
``rtl/sq/wd_cb.sv``              350-355      a commit-buffer miss that joins an MSHR in
                                              the cycle that MSHR wakes or the cycle after
===============================  ===========  =============================================

An MSHR wakes in its hold phase, in which it refuses new misses to its line,
and it stays there until it is released, so a miss can be answered with an
MSHR that wakes in the same cycle only when the cache passes the MHU's answer
on a cycle or more after the MHU gave it. Both caches answer a commit-buffer
write in the cycle the MHU takes its miss, so the commit-buffer lines cannot
be reached. They are excluded, and the commit-buffer checker asserts
(``a_dc_join_not_woken``, ``a_sc_join_not_woken``) that no drain response
names an MSHR that woke in its own or the previous cycle.

The data cache registers its atomic response, so an atomic that misses into
an MSHR in the cycle the MHU installs its line (or takes an error grant for
it) sees the wake together with its response. ``drain_on_fill`` and
``atomic_on_fill`` did not reach this because a data-cache fill holds the
shared pipe, which the atomic also uses, until the install cycle.
``atomic_join_wake`` reaches it in the full build: the atomic is swept over
the error grant of a younger load's miss, and over the stack-cache fill of a
younger s0-based load, with the core model's decode bubbles, issue delays and
start-grant delays off. In one run of that test on the full build every line
of the sequencer was covered (its coverage file read with
``verilator_coverage``). The sequencer's test of a wake one cycle before its
response can never be met, for the same reason as in the commit buffer, but
it is one term of a condition and not a line of its own.

The load-queue exclusions named two lines that an edit of the load queue had
moved, so they excluded two covered lines and left the two default arms
counted. They were moved to the default arms, and every exclusion now names
its source text, so that the run stops when a line moves again.

The tracker's resolution counts have default arms that no load can reach,
because a load is never INELIGIBLE and an sp-based load is never UNTRACKED.
They are excluded. The case arms that ended in ``return``, which Verilator
5.052 does not count, were rewritten, and the tracker now reaches 95.3 % of
its branches in the full build and all of them with build 011 merged.

``make coverage`` took 1,037 s for build 011 (the files of 111 and 110 were
reused), most of it the compilation of its instrumented test binary, on a
machine that other jobs kept at a load of about 25 on its 8 cores. When
``make test`` has left its coverage files, the target only merges them and
reports. With the files of the three builds in place it took 72 s, of which
6.6 s were CPU time, on the same machine. Eight builds hold 456 files instead
of 171, so the merge of eight should take under 20 s of CPU time. This
has not been measured.

4.3 Cover point counts
----------------------

Five cover points watched meetings that the Interface Specification rules
out, so they could never be hit. Each was replaced by an assertion that the
meeting never happens, and the misaligned-load point also by points on what a
misaligned load does. The changes are listed below.

================================  ===========================================  ==============================
Removed point                     Replaced by                                  Rule
================================  ===========================================  ==============================
``c_inv_beat``, ``c_down_beat``   ``a_snoop_not_beat`` (bound to the MSHRs),   the L2 sends no snoop for a
                                  and ``a_no_snoop_in_grant`` (miss-handling   line between its grant and
                                  checker): no snoop accepted for a line       the grant acknowledgement
                                  from its first good grant beat to the
                                  acknowledgement
``c_inv_filling``,                ``a_snoop_not_filling`` (bound to the        snoop ready is low while the
``c_down_filling``                MSHRs), and ``a_no_snoop_of_fill_line``      snoop's line is on a fill port
                                  (miss-handling checker)
``c_load_misaligned``             ``c_load_split`` (second part of a           misaligned loads are done in
                                  line-crossing load merged),                  hardware, and a misaligned LR
                                  ``c_lr_misaligned`` (misaligned LR fault on  raises the misaligned
                                  the store-completion port) and the           exception
                                  assertion ``a_no_load_misaligned`` (no
                                  result carries the cause)
================================  ===========================================  ==============================

With the three builds merged every one of the 92 points was hit, the least
often ``c_recover_sp_unknown`` and ``c_recover_s0_unknown`` (6 hits each),
``c_down_sending`` (13) and ``c_inv_sending`` (19). In the full build alone
only ``c_res_untracked`` is never hit, since every register is tracked there.
No assertion failed in any test of the three builds, the new ones included.
In the eight-build merge of section 4.2 all 93 points were hit.

5. Mutants
==========

The rows of ``dv/mutants/table.tsv`` were drawn with shuf across the units
before any run, half of them in control logic. Each row holds the file, the
line, the fault operator, the old and new text and the tests that must catch
it. Rows M14 and M25 have left the table (section 5.2), so rows M31 (load
queue) and M32 (data cache) were drawn from data logic with
``scripts/mutants.py draw --class data``, and the table again holds 30 live
rows. The two rows were committed before they were run.

The loop bounds of the load queue and store queue became the unit parameter
``ENTRIES`` when their reduced-size builds were added, so the old and new text
of rows M12 and M17 were changed to the renamed bound. The line and the fault
(``<`` to ``>=`` on the entry loop) are the same as drawn. For the same reason
row M10 compares the lap bit ``ENTRY_W`` of the disambiguator pointers instead
of ``FED_IDX_W``, with the line and the fault (``==`` to ``!=``) as drawn.
The stack-cache victim pick of row M22 gained a second line when a set whose
ways are all held for loads was made to wait, so the row's text is the first
of the two lines, and the fault (the first ``&&`` to ``||``) is as drawn.

``make mutants`` runs every row, and it is the last stage of ``make ci``. A
row finds its line by the old text, so it follows the line when other edits
move it. When the text occurs more than once in the file, the line is mapped
from the file as it was when the row was drawn. A mutant is killed by a test
failure, the testbench cycle watchdog or a failed assertion. A build error or
a wall-clock time-out kills nothing. A test that stops with neither a verdict
nor an error message, as after a crash, cannot judge its row and fails the
run, and so does a test command that exits with an error but reports no
failing test. A mutant that Verilator or slang rejects does not build, and
every mutant is put through slang on a copy of the RTL holding that row alone.

5.1 Mutant schema
-----------------

Every row whose fault can be chosen at run time is applied to one shared copy
of the tree, the schema copy. The smallest
expression that holds the fault, and that parses as a whole expression in
both the old and the new file (Verible), is replaced by

.. code-block:: systemverilog

   ((wd_mutant_pkg::mutant_sel == 12) ? (entry >= LQ_ENTRIES) : (entry < LQ_ENTRIES))

where the select is read from the plusarg ``+MUTANT=<row number>`` and is 0
without it. The select package exists only in the schema copy. Before the
build the script checks in text that resolving every guard to its old side
gives the unmodified file, and that resolving one row's guard to its new side
and the others to their old side gives exactly that row's one-line mutant. A
fault in a constant expression (a genvar loop bound, a generate condition or
a dimension) cannot be selected at run time, so its row gets a copy and build
of its own. Row M02 is the only such row. The guards of a run are listed in
``mutants/schema/guards.txt`` in the build folder.

The schema copy is built once for the top-level testbench and once for the
tracker unit testbench. The row tests first run on these models with no row
selected, which is the unmodified design, and a row whose test fails there (a
listed known failure included) cannot run and fails the run. Each row then runs its tests on the same models
with its own select, one test at a time, until one of them kills the mutant.
Rows run ``nproc / JOBS`` at a time, each in a build folder of its own that
links the schema models.

A row leaves the table only when ``dv/mutants/removed.tsv`` names it with its
reason, which must be a line that is gone or a mutant that does not build, and
every run checks that the reason still holds. A row whose text is not found,
or whose mutant does not build, and which is not listed there fails the run,
so that an edit which moves a line out of reach is seen. At most two survivors
may be waived, each with its reason in ``dv/mutants/waivers.tsv``. None is
waived. The run prints one line for each row with its verdict and wall time,
then a total.

Mutant builds leave out the coverage counters of the test builds, which no
verdict reads, and compile the top-level model at ``-O0``. The tracker unit
testbench keeps the optimization of its own build script.

5.2 Results
-----------

The last run of ``make mutants``, as the last stage of ``make ci`` on a clean
clone, is listed below, each row with its line in this tree, the test that
killed it and the wall time of the row (tests only for the schema rows, and
build and tests for row M02, which has its own copy). The schema models were
built before the rows ran. All 30 live rows were killed, none survived and
none is waived. The stage took 273 s of wall time and 649 CPU seconds on the
8-core machine, and 195 s and 361 CPU seconds in the next clean-clone run,
with the same verdicts.

===  ====  ===============================  ===============  ===================================  ======
Row  Unit  Line                             Verdict          Caught by                            Time s
===  ====  ===============================  ===============  ===================================  ======
M01  rvt   ``rtl/rvt/wd_rvt.sv:121``        killed           tracker unit testbench               1
M02  rvt   ``rtl/rvt/wd_rvt.sv:402``        killed           tracker unit testbench               63
M03  rvt   ``rtl/rvt/wd_rvt.sv:217``        killed           unit testbench ``random_plain``      2
M04  rvt   ``rtl/rvt/wd_rvt_slot.sv:101``   killed           unit testbench ``four_sp_updates``   3
M05  ckpt  ``rtl/ckpt/wd_ckpt.sv:63``       killed           tracker unit testbench               0
M06  ckpt  ``rtl/ckpt/wd_ckpt.sv:41``       killed           tracker unit testbench               0
M07  eau   ``rtl/eau/wd_eau_eiq.sv:203``    killed, alone    ``throughput``, assertion            14
M08  eau   ``rtl/eau/wd_eau.sv:132``        killed           ``early_stack_d6``, assertion        1
M09  eau   ``rtl/eau/wd_eau.sv:349``        killed           ``four_sp_updates``                  11
M10  fed   ``rtl/fed/wd_fed.sv:74``         killed           ``fed_overflow_recover``, assertion  1
M11  fed   ``rtl/fed/wd_fed.sv:81``         killed           ``fed_overflow_recover``, assertion  1
M12  lq    ``rtl/lq/wd_lq_order.sv:68``     killed           ``store_load_replay``                4
M13  lq    ``rtl/lq/wd_lq.sv:136``          killed           ``store_load_replay``, assertion     1
M14  lq    ``rtl/lq/wd_lq_order.sv``        left, line gone  none
M15  lq    ``rtl/lq/wd_lq_order.sv:77``     killed           ``store_load_replay``                4
M16  sq    ``rtl/sq/wd_sq.sv:307``          killed           ``forward_bytes``, watchdog          5
M17  sq    ``rtl/sq/wd_sq.sv:735``          killed           ``forward_bytes``, assertion         1
M18  sq    ``rtl/sq/wd_sq.sv:799``          killed           ``forward_bytes``, assertion         1
M19  cb    ``rtl/sq/wd_cb.sv:485``          killed           ``forward_bytes``                    10
M20  cb    ``rtl/sq/wd_cb.sv:484``          killed           ``forward_bytes``                    10
M21  sc    ``rtl/sc/wd_sc_rd.sv:174``       killed           ``lrsc_migration``, assertion        2
M22  sc    ``rtl/sc/wd_sc_fill.sv:135``     killed           ``kill_sc_fill_snoops``              20
M23  dc    ``rtl/dc/wd_dc_shared.sv:299``   killed           ``kill_sc_other_line``               11
M24  dc    ``rtl/dc/wd_dc_shared.sv:203``   killed           ``dcache_hit_latency``, assertion    1
M25  dc    ``rtl/dc/wd_dc.sv``              left, no build   none
M26  dtlb  ``rtl/dtlb/wd_dtlb.sv:359``      killed           ``kill_walk_across_sfence``          6
M27  dtlb  ``rtl/dtlb/wd_dtlb.sv:400``      killed           ``page_faults``                      3
M28  mhu   ``rtl/mhu/wd_mhu_mshr.sv:452``   killed           ``snoop_migrating_early``            14
M29  mhu   ``rtl/mhu/wd_mhu_snoop.sv:275``  killed           ``snoop_migrating_early``            13
M30  mhu   ``rtl/mhu/wd_mhu_wb.sv:109``     killed           ``evict_then_miss``, watchdog        7
M31  lq    ``rtl/lq/wd_lq.sv:763``          killed           ``kill_lq_dropped_miss``, watchdog   23
M32  dc    ``rtl/dc/wd_dc.sv:260``          killed           ``throughput``                       12
===  ====  ===============================  ===============  ===================================  ======

Before this run, ``kill_sc_fill_snoops`` had failed on the unmodified design
once the recovery-kill changes were merged, because its snoops invalidated
its six lines before a victim was needed, so row M22 could not run. Its
stimulus was reworked as described below. Row M22 was then run alone with
``scripts/mutants.py run M22``, which killed it in ``kill_sc_fill_snoops``:
the L2 model received a GetS for a line it still listed in S, so a
stack-cache line had been lost without an eviction.

The reworked ``kill_sc_fill_snoops`` passes on all eight builds in ``make
test``. On the stack-cache builds it gives about 80 evictions of the lines
that only the stack cache holds. Without the stack cache, sixteen lines 4 KB
apart overflow one data-cache set at the snoop rate of the other busy tests,
and at least 8 evictions of the lines and 20 snoop answers are required.

Rows M22, M23, M26 and M31 survived the tests first listed for them and are
killed by the tests below, which were added to their rows. Row M32 survived its first four tests and is killed by
``throughput``, which was added to its row: with the default of the pair
conflict set, load pipe 1 never claims a bank, and the burst of two loads a
cycle stalls issue.

=============================  ==============================================================
Test                           Stimulus and check
=============================  ==============================================================
``kill_sc_other_line``         LR of one line, then SC of the next line, which must fail and
                               leave memory unchanged; every third round an SC of the reserved
                               line succeeds
``kill_walk_across_sfence``    loads behind an sfence.vma start long walks while a slow uop
                               holds the sfence.vma back, so the flush lands before the walks
                               answer; a walk accepted before the flush and answered after it
                               must be followed by a new walk of its page
``kill_sc_fill_snoops``        Twelve lines of one stack-cache set are touched back to back
                               through s0, half of them stored, so victims are picked while
                               snoops are in flight. Three of them are then read through
                               another base and move to the data cache. Snoops are frequent
                               and snoop responses slow. Data is checked by the model and the
                               cache checkers, and at least 16 evictions of the lines that
                               only the stack cache holds are required. Without the stack
                               cache sixteen lines 4 KB apart overflow one data-cache set,
                               snoops come at the rate of the other busy tests with no
                               second-agent writes, and at least 8 of the lines' evictions
                               are required.
``kill_lq_dropped_miss``       60 recoveries, each placed 0 to 4 cycles after the issue of a
                               wrong-path back-end load of a cold stack line through a copy of
                               sp; the first correct-path load reads the same line through sp
                               (or s0), takes the squashed load's queue entry and needs the
                               line on the stack side; data from the model, no snoops
=============================  ==============================================================

Row M31 stops reporting a load that was squashed in E3 as settled in the cycle
after. Its miss still takes an MSHR with the squashed entry as first waiter,
and when the entry already holds the next load, the held line refuses that
load's own stack-side miss, so ``kill_lq_dropped_miss`` stops on the cycle
watchdog. With no row selected, the schema copy of the full build passes the
test in all of its 60 rounds, and so do the test builds of combinations 111
and 000. It was not run on the other six combinations, because a run on all
eight was stopped from outside before its first two builds finished.

Row M07 drops the age update of the early-issue queue, so that every waiting
load counts as the oldest. This matters only when two claimed loads of one
side wait in the queue together, because both are then taken through one port
with their fields merged. The row was killed by the watchdog in
``fed_overflow_recover`` until the L2 model gained its snoop flood setting,
whose check draws a random number in every cycle without a waiting snoop,
also at its default rate of zero. That draw shifts every later random choice
of the testbench models. With the mutant applied, the test held two loads of
one side in the queue in 6 cycles (and up to 5 loads) on the commit before
that change, and never more than one load on the commit after it, so the four
tests first listed for the row pass. The block did not cause the change,
because the early address unit is unchanged since its sizes became parameters
and the data-cache and miss-handling changes made with the flood setting
still let the test kill the row. On a copy of the present tree whose L2 model
skips the draw at a rate of zero, ``fed_overflow_recover`` again holds two
loads of one side in 6 cycles and kills the row by the watchdog. ``throughput`` was added to the row, and a
run of this row alone with ``scripts/mutants.py run M07`` killed it in
``throughput`` on the early address unit's assertion ``a_dc_offer_stable``
(an early data-cache offer withdrawn before it was taken), after its four
first tests had passed. All five tests passed on the schema copy with no row
selected. The other rows of the table were not run with it.

Row M13 was waived earlier as equivalent at the ports, and is now killed by
the load-queue checker's assertion ``kill_covers_squashed``, so the waiver was
withdrawn. The line of row M14 was removed when the load queue moved to one
owed replay per entry, so the row leaves the table.

Row M25 widens a tag select past the physical address. slang rejects it
(``-Wrange-oob``) and Verilator ``-Wall`` stops on ``SELRANGE``, so
``make lint`` fails on the mutant and the row leaves the table as one that
does not build. The test build, which does not stop on warnings, would accept
it, and the value cut back to the tag width is the unmodified one.

The clean-clone run of ``.ci/run`` on the current RTL killed 29 of the 30
live rows with none waived. Row M26 could not run, because its test
``kill_walk_across_sfence`` failed on the unmodified RTL on the builds with
full tracking: the core model had stopped leaving open the first hold-off
cycle in its count of ``DROP_HOLDOFF``, and the block counts a load decided
in the decode cycle of the OP_TLBSYS uop there. The model leaves that cycle
open again. Row M22 is killed by ``kill_sc_fill_snoops`` (assertion
``a_exclusive_fill``), and ``random_quiet`` was added to its row, since it
also kills the row under the rotating fill pick. The rows ran in 287 s and
709 CPU s.

5.3 Build cost
--------------

A mutant build cannot reuse the objects of the unmodified build when the
design is verilated flat. Verilator flattens the design into one root class,
and a one-line fault changes the header of that class, which every generated
file includes (row M13 changes 13 of the 110 generated files, the root header
among them, because a net that was optimized away is kept). The compiler
cache then saves only the Verilator runtime objects. The CPU time (user) of
one build of the full configuration, with the generated files compiled one by
one, was measured by hand on the loaded machine and is listed below.

=================================================  =========  ==========  ===========
Build                                              Verilator  C++ (-O0)   Peak memory
=================================================  =========  ==========  ===========
test build, with coverage counters                 43 s       465 s       0.8 GB
the same without coverage counters                 38 s       299 s       0.7 GB
row M13 after that, same cache                     39 s       306 s       0.7 GB
=================================================  =========  ==========  ===========

Leaving out the coverage counters saves about a third of a row. Verilator's
hierarchical mode was tried by hand as well, with the units of the tracker,
checkpoints, early address unit, queues, commit buffer, DTLB, miss handling
and registers as blocks of their own, so that a row would recompile only its
own block. The cache and data-cache units stayed in the top block, because the
exclusivity checker reads their tag arrays. A block library cannot hold the
testbench's timing controls, so the blocks were verilated without the
testbench, and the top without the binds into the blocks. The unmodified copy
built this way passed the 13 row tests of rows M11 to M25, but ran them 4 to 6
times slower than the flat build.

Its first build took 544 s of user and 538 s of system CPU time. Row M13 built
after it with the same cache took 469 s of user and 62 s of system CPU time
(224 s of wall time on 3 jobs), and took 121 of its 252 compile units from the
cache. The root header of the top block still changed with the mutant, because
it still held nets of the load queue, so the top block recompiled. The mode
saved no CPU time and was not kept.

The schema of section 5.1 replaced the build of every row. A run of all rows
now builds three models: the schema copy for the top-level testbench and for
the tracker unit testbench, and the own copy of row M02. Before it, every
top-level row built a model of its own for about 340 CPU seconds (about 8,200
for the 24 top-level rows), and the six tracker and checkpoint rows took
845 CPU seconds in CI. The two complete runs made on the schema are listed
below, with their CPU time (user plus system) from the time line of the run.

==========================================  ===========  ===========  ==============
Run of all 32 rows                          User         System       Machine load
==========================================  ===========  ===========  ==============
before ``kill_lq_dropped_miss`` was added   649 s        33 s         11 to 16
``make mutants``                            660 s        462 s        30 to 38
==========================================  ===========  ===========  ==============

In the first run rows M31 and M32 survived and row M22 was judged on its other
tests, because the run did not yet treat a known failure as a test that fails
unmodified. In the second run the machine ran out of memory at times, which
accounts for its system time. The schema model was compiled at ``-O0`` in
both. A build at ``-O1`` would compile longer and run the row tests faster,
and it has not been measured.

6. CI time
==========

Lint runs the eight builds side by side with one job for each core, and
elaboration runs at most three at once. Test builds run ``nproc / 2`` at a
time with two compile jobs each, and every build goes through a compiler
cache (ccache). The proofs and the mutants run side by side at the end.

The last ``.ci/run`` on a clean clone (commit 460d57f, with an empty home
folder) passed in 1,258 s on the 8-core machine, with no layout running and
the build of one netlist testbench beside it. The stages
took, in wall time and CPU time (user plus system): lint 12 s (66 s), elab
229 s (693 s), test 819 s (4,678 s), coverage 10 s (10 s), formal 26 s
(68 s) and mutants 162 s (413 s). The whole run, package installation
included, took 5,930 CPU s, within the 11,000 CPU s that a 2-core machine
allows in two hours. The test stage counted 1,077 passed and the 24 listed
known failures (``snoop_burst_offer``, ``snoop_stress_offer`` and
``evict_during_hold`` on each build), every FAIL line matching its listed
reason. Coverage met every unit's target (data cache lines 99.4 % and
branches 98.1 %, stack cache lines 99.1 %, every other unit 100 %) and hit 96
of 96 cover points, the four proofs passed and the mutant stage killed 30 of
30 live rows. A run of the commit before, identical but for two coverage
exclusions that had not followed their lines after the tracker's T2 change,
took 1,116 s and failed only in coverage on those exclusions.

The test stage was measured build by build on the 8-core machine, beside
layouts, syntheses and other testbench builds (load average 3 to 13, median
8). Each build was made by ``dv/tb/run.sh`` with two compile jobs, and the
tests of its suite were run two at a time on that binary, with the runner's
arguments, under ``/usr/bin/time``. CPU time is user plus system time. A
cycle count is the simulated time that Verilator reports at the end of a run,
divided by the 10 ns clock period. These figures were measured by hand in this
way, not by a make target. CPU time on this machine rises with the load (one
compile unit took 85 s at a load of 5 and 119 s at a load of 9), so two
variants are compared only when they run side by side, one process each, on
the same test or compile unit. The commit measured is 84f584c, and the results
are listed below.

=====================================  ==========  ==========
Step of the test stage                 Build 111   Build 000
=====================================  ==========  ==========
Verilator                              42 s        20 s
C++ compiles                           464 s       219 s
tests of the suite                     143 runs    132 runs
cycles simulated                       1,988,000   1,669,000
CPU time of the tests                  778 s       375 s
=====================================  ==========  ==========

Build 111 was made first, with an empty compiler cache, and build 000 took
the six runtime objects (about 21 s) from it. The tests of 000 ran beside
those of the variant below. The 20 tests of build 111 with the most CPU time
are listed below.

==============================  ========  ========
Test on build 111               Cycles    CPU time
==============================  ========  ========
``random_system``               245,300   101.6 s
``random_system+9``             243,300   87.3 s
``random_system_slow_walk``     212,500   83.4 s
``programs``                    66,100    29.4 s
``forward_window``              51,800    27.7 s
``programs_measure``            58,500    27.0 s
``snoop_stress``                47,300    22.5 s
``snoop_stress_offer``          47,300    20.8 s
``snoop_stress+16``             37,200    16.9 s
``snoop_gap_sweep``             39,700    11.5 s
``p3_store_victim``             34,500    10.2 s
``killmeet_start_recover``      30,100    10.1 s
``evict_during_hold``           25,500    8.8 s
``random_squash``               16,900    8.3 s
``wb_snoops``                   18,300    7.6 s
``random_stream``               16,800    7.6 s
``random_stream+110``           18,000    7.4 s
``atomic_on_fill``              23,100    7.3 s
``random_stream+128``           15,800    7.1 s
``random_stream+29``            15,700    6.6 s
==============================  ========  ========

The three ``random_system`` runs take a third of the test time of build 111.
The tests that were read for it (``programs``, the random tests,
``snoop_stress``, ``forward_window`` and ``random_system``) stop 50 cycles
after the last commit of their program, and the testbench holds no long wait
of a fixed length. The other tests were not read for this. The tracker unit testbench, two builds
and their runs, took 121 s. Taking the mean of builds 111 and 000 for each of
the eight builds, the test stage needs about 7,700 CPU s at this load, against
the 13,559 CPU s of the clean-clone run below. That run had four builds and
eight tests at once beside two syntheses and other builds, so most of the
difference is likely to be load.

Two changes were made, and each was compared side by side with the build
before it. Line coverage is now turned off in the testbench, model and
checker files (section 4.1). Those files held 7,043 of the 9,580 counters of
build 111, and every run counted and wrote them. Model functions are now
split at 3,000 statements (``--output-split-cfuncs``), so the compiler works on
shorter functions. With both changes every log of the suites of 111 and 000
matched the log of the same test before them, line for line except for
Verilator's closing report. The counts of every line, branch and cover point of
``rtl/`` in every coverage file matched too. ``scripts/coverage.py``, the
script of ``make coverage``, limited to the two builds, read all 275 files in
4 s, passed every unit and hit 96 of 96 cover points. The paired results are
listed below.

==============================  =========================  ============================
Change, side by side            Test CPU time              C++ of the model, build 111
==============================  =========================  ============================
no line coverage outside rtl/   111: 712.6 s to 665.8 s    273.7 s to 260.3 s
                                000: 374.9 s to 360.1 s
functions split at 3,000        111: 550.6 s to 553.4 s    291.5 s to 249.9 s
(against no line coverage)
functions split at 1,000        111: 525.1 s to 540.2 s    253.2 s to 229.5 s
(against 3,000, not kept)
==============================  =========================  ============================

The coverage files of build 111 shrank from 172 MB to 46 MB, and reading them
took 2.6 CPU s instead of 8.8 s. Applied to the figures above, the two changes
bring the test stage to about 6,960 CPU s. With the other stages at their
figures in the clean-clone run below, ``make ci`` would need about
10,200 CPU s, which has not been measured. The split also applies to the
mutant and netlist builds, which are compiled at ``-O0`` and have not been
timed with it.

Other options were measured and not kept. At ``OPT_FAST=-O0`` the C++
compiles of build 111 took 221 s instead of 428 s, but ``random_stream`` ran
32.5 s instead of 5.8 s and ``killmeet_start_recover`` 38.2 s instead of
7.5 s, run at a similar load but not side by side. ``--prof-cfuncs`` gives each process a function of its own, which Verilator
then shares between the settle and evaluation code, so the generated C++ fell
from 87 MB to 57 MB and a build took 256 CPU s against 468 s, not side by
side. Side by side, its tests took 45 % more CPU time over the first 68 tests
of the suite. The compiler cache supplies the six runtime objects to every
build after the first. The model differs between builds, and ``make coverage`` and
``make mutants`` build nothing that ``make test`` has built, because the
mutant schema is another RTL tree. A profile of ``random_stream`` (``perf`` on
a ``--prof-cfuncs`` build) put the tracker checker at 7 % of the run in that
build, the largest share of any checker, because it updates the shadow of every checkpoint
for every learned value in each cycle. It has not been changed.

An earlier ``.ci/run`` on a clean clone (commit 581ae6f, 1,101 top-level and
unit runs) took 3,366 s on the 8-core machine beside two syntheses and up to
seven testbench builds of other work: lint 26 s (171 CPU s), elab 581 s
(1,724 CPU s), test 2,138 s (13,559 CPU s), coverage 100 s (96 CPU s),
formal 71 s (150 CPU s) and mutants 450 s (1,144 CPU s), about 17,100 CPU s in
all, above the 11,000 CPU s that a 2-core machine allows. Lint and elab
passed. The test stage counted 1,077 passed and 24 failed: the known failures
of ``snoop_burst_offer`` on eight builds, and ``snoop_stress_offer`` and
``evict_during_hold`` on eight builds each, of which the last two were not
yet listed. They were then listed with their reasons, and every FAIL line of
the run matches its listed reason. Coverage stopped on eight exclusions whose
lines had moved. With the exclusions moved, ``coverage.py`` on the same build
folder reached every unit's target (data cache lines 99.4 % and branches
98.1 %, stack cache lines 99.1 %, every other unit 100 %) and 96 of 96 cover points. Formal
failed the disambiguator proof, because its harness left the new commit
count of the disambiguator undriven. Driven with each release, the proof
passes at its depth of 8. The mutant stage killed 29 rows and found the line
of M24 changed by a realignment, so its text was updated to the realigned
line with the same fault. Run alone by ``scripts/mutants.py run M24`` on the
next commit, M24 was killed by ``dcache_hit_latency``. The whole run was not
repeated after these changes.

An earlier ``.ci/run`` on a clean clone (commit 103a30a, 1,013 top-level and
unit runs) took 1,545 s on the 8-core machine beside one netlist test: lint
14 s (72 CPU s), elab 265 s (803 CPU s), test 937 s (5,565 CPU s), coverage
46 s (49 CPU s), formal 48 s (101 CPU s) and mutants 235 s (565 CPU s),
about 7,150 CPU s in all. Every stage passed except coverage, which failed
because the four known failures of ``amo_lookup_flood`` stop on an assertion
and write no database. After ``coverage.py`` was changed to report a listed
known failure without a database and not fail on it, the coverage stage
passed on the same build folder. The full run was not repeated.

An earlier complete ``.ci/run`` on a clean clone, with the suite at 96 tests a
build, took 2,351 s on the 8-core machine, with little else running: lint
19 s (133 CPU s), elab 689 s (2,075 CPU s), test 1,264 s (6,822 CPU s),
coverage 36 s (36 CPU s), formal 48 s (121 CPU s) and mutants 287 s
(709 CPU s), about 9,900 CPU s in all.

An earlier complete ``.ci/run`` on a clean clone took 2,647 s on the 8-core machine
while a full ``make mutants`` ran beside it. ``make ci`` prints each stage's
wall and CPU time: lint 25 s (129 CPU s), elab 965 s (3,605 CPU s), test
1,325 s (5,999 CPU s), coverage 23 s, formal 49 s and mutants 259 s
(845 CPU s). Single steps were timed by hand with ``/usr/bin/time`` on a machine that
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
in the one flat module, took about three quarters of the CPU time. It builds
its graph of paths bit by bit and copies a cell's whole port for every edge it
adds, so its time grows with the square of the port width. The wide 2:1 and
bitwise muxes dominate it (up to 14,336 bits, from the load-queue entry
arrays). ``make elab`` now runs ``scc`` on the coarse cells first, then maps
the 2:1 and bitwise muxes of 256 bits or more to gates and runs ``check``.
The mapping keeps every net, driver and path, so ``check`` looks at the same
netlist bit for bit. The two scripts were run on combo 111 on the loaded
machine, and the results are listed below. Both pass.

=========================  ==========  ===========  =================  ===========
Script, combo 111          CPU time    Peak memory  ``check`` pass     Load
=========================  ==========  ===========  =================  ===========
previous                   252 s       3.4 GB       182 s              6 to 9
previous                   277 s       3.4 GB       205 s              17 to 20
current                    210 s       4.8 GB       105 s              30 to 38
=========================  ==========  ===========  =================  ===========

The current script took a quarter less CPU time than the previous one while
the machine was more heavily loaded. The mapping raises the peak memory of an
elaboration by about 1.4 GB, so ``make elab`` runs at most three at once. The
clean-clone runs below elaborated all eight combinations with the current
script, and every one passed.

The current script was also run on copies of the RTL with one fault planted
in the load queue on ``kill_any``, with the results below.

================  ======================================================  ==========================================
Fault             Planted                                                 Result
================  ======================================================  ==========================================
latch             ``always_comb`` that sets a variable only while         fails, ``scc`` finds one loop (the slang
                  ``flush`` is set, ORed into ``kill_any``                frontend keeps the old value by feedback,
                                                                          not by a latch cell)
loop              ``kill_any`` ORed with a term of ``alloc_fire``, which  fails, ``scc`` finds one loop
                  is derived from ``kill_any``
undriven          a ``wire`` with no driver, ORed into ``kill_any``       fails, ``check`` reports the wire used
                                                                          with no driver
multiply driven   a ``wire`` driven by ``recover`` and by ``flush``,      fails, ``scc`` finds one loop, because the
                  ORed into ``kill_any``                                  two drivers are joined into one net
multiply driven   a ``wire`` driven by ``head_q[0]`` and ``tail_q[0]``,   fails, ``check`` reports conflicting
                  ORed into ``kill_any``                                  drivers of ``head_q[0]``
================  ======================================================  ==========================================

The Yosys script of ``make elab`` was also run on a small two-module design
with planted faults. A combinational loop across the two modules and a net
with two drivers failed it. A latch failed it as a logic loop, not as a latch
cell. An undriven variable feeding a submodule input passed, because the slang
frontend drives an undriven variable with a constant x. That fault is found by
``make lint`` instead, where Verilator ``-Wall`` stops on ``UNDRIVEN``.

A clean-clone run of ``.ci/run`` at commit d84a58c on the 8-core machine,
beside a layout and a synthesis, took 1,177 s of wall time and about
5,100 CPU s (lint 70, elab 127, test 4,411, coverage 28, formal 66, mutants
436). The test stage counted 964 passed and the 16 known failures of the
from-offer snoop judge. The elaboration of build 111 was stopped by the
kernel's out-of-memory killer, so the run exited non-zero, and the same
elaboration passed when run alone afterwards. Every other stage passed.

A clean-clone run of ``.ci/run`` on the 8-core machine, with two layouts
running beside it, passed with the CPU times below (user plus system, as
``make ci`` prints them). The whole run took 1,976 s of wall time.

=========  ==========  =========
Stage      Wall time   CPU time
=========  ==========  =========
lint       22 s        119 s
elab       452 s       1,315 s
test       1,269 s     3,950 s
coverage   9 s         8 s
formal     28 s        57 s
mutants    195 s       361 s
total      1,976 s     5,809 s
=========  ==========  =========

An earlier clean-clone run took 6,811 CPU seconds and failed only in its
coverage stage, on five exclusions whose lines had moved, which were then
corrected. With ``make elab`` at three elaborations at once, a 2-core machine
needs at least an hour for the whole of ``make ci``.

The last clean-clone run, made before the round-robin fill pick of the
miss-handling unit, took 3,522 s of wall time beside a layout, a synthesis
and other builds, with two elaborations and two testbench builds at once. It
took about 9,770 CPU seconds (lint 137, elab 2,254, test 6,364, coverage 25,
formal 144 and mutants 840), and its mutant stage 347 s of wall time. Its
test stage counted 703 passed and one failed, ``snoop_stress+12@000``, a
listed known failure. CI aims at half an hour, which the runs on this shared
machine have not met.

The latest clean-clone run of ``.ci/run`` ran with one elaboration and three
testbench builds at once (``ELAB_JOBS=1``, ``BUILD_PARALLEL=3``), beside a
layout in detailed routing at 12 to 14 GB, and took 3,645 s of wall time
(lint 23 s, elab 1,768 s, test 1,494 s, coverage 41 s, formal 40 s and
mutants 278 s) and about 9,400 CPU seconds. Lint, elab, coverage and formal
passed. The test stage counted 904 passed and 3 failed: ``atomic_mshr@110``,
``evict_reserved_line@101`` and ``evict_reserved_line@100``, which were then
listed as known failures. Coverage reached every unit's target (data cache
lines 99.3 % and branches 98.0 %, stack cache lines 99.0 %, every other unit
100 %) and 96 of 96 cover points. The mutant stage failed: 29 rows killed, 2
out of the table and M07 (the early-issue queue's age update) survived its
four tests, which had killed it by the watchdog in ``fed_overflow_recover``
in the earlier runs. The cause, a shifted random sequence of the L2 model, is
given in section 5.2. After the run, the mutant was applied by hand to a copy
and ten tests were run on it: ``throughput``,
``sustained_throughput``, ``random_stream`` and ``random_quiet`` stopped on
assertions of the early address unit's and the load queue's checkers
(``throughput`` on ``a_dc_offer_stable``), and ``programs_measure``
and ``early_over_misaligned_store`` on the watchdog. ``throughput`` was added
to the row's tests, which kill the row when it is run alone (section 5.2).


The next clean-clone run of ``.ci/run`` (commit d87c384) ran with two
elaborations and three testbench builds at once (``ELAB_JOBS=2``,
``BUILD_PARALLEL=3``) beside testbench builds and a synthesis, and took
3,705 s of wall time (lint 117 s, elab 1,398 s, test 1,784 s, coverage 54 s,
formal 39 s and mutants 308 s) and about 10,230 CPU seconds (lint 151,
elab 2,386, test 6,782, coverage 54, formal 105 and mutants 751). Lint,
elab, test (915 passed, none failed), formal and mutants (30 of 30 live rows
killed, M07 by ``throughput`` on ``a_dc_offer_stable`` and M22 by
``kill_sc_fill_snoops`` on ``a_install_over_clean``) passed. Coverage failed,
because the exclusion of the data cache's fill-state default arm no longer
matched its line after the held-victim change. The exclusion was moved to
the line, and ``make coverage`` in the same clone then passed: every unit at
100 % except the data cache (lines 99.4 %, branches 98.0 %) and the stack
cache (lines 99.1 %), and 96 of 96 cover points. The run was not repeated.
After it, the store pipe was held while an atomic completion waits and
``random_system`` was added outside the suite. The whole suite then passed
on builds 111 and 000 (``dv/tb/run.sh``), and the 38 store, atomic and
non-cacheable tests on 110 and 010. ``random_system`` has since joined the
suite (section 2.3), which adds about 450 CPU seconds to ``make test``.

7. Gate-level checks
====================

The synthesized netlists are checked outside CI by two modes of
``syn/run.sh``. Both take the netlist of the last ``make synth`` under
``BUILD``, or the file named by ``NETLIST``, and read the RTL from the flow's
snapshot beside it, so that the ports match the netlist.

7.1 Reset check from X
----------------------

``syn/run.sh gate <top>`` simulates the netlist in Icarus Verilog with the
PDK's Verilog cell models and the RAM macro models of ``syn/wd_macros_sim.v``.
Every flop and every RAM row starts at X, with no reset value assumed. Reset
is held for 8 cycles and then released for 16 idle cycles, with every input
at 0 except the privilege field of the system state inputs, which is held at
machine mode (3). The bench is generated at run time by
``syn/wd_gate_bench.py`` from the top's port types, as slang elaborates them,
and the port widths must match the netlist.

Every output bit belongs to one of the classes of the Interface
Specification (section 3), as its port tables give them: valid (a valid,
request, kill, pulse or event count), ready, level (state, or the answer to a
request in the request's own cycle) and payload (an index, address, data or
flag that a valid qualifies). Payload is not checked. The port-class table of
``syn/wd_gate_bench.py`` holds one row for every output of every unit and of
the block. A struct row names the struct's control fields, and every other
field of the struct is payload. Most struct rows name ``valid`` alone. The
bench is not built when an output has no row, a row names no output or no
field of its struct, or a struct row names no control field, so a renamed or
added port cannot pass unclassified. The values required in each cycle are
listed below (Interface Specification, section 2.1).

=================  ==============  ================  ===================
Control output     Reset cycles    Last reset cycle  Idle cycles 1 to 16
                   1 to 7
=================  ==============  ================  ===================
valid              0               0                 0
ready              0               0                 0 or 1
level              any             0 or 1            0 or 1
=================  ==============  ================  ===================

The rows that are not of class valid with ``valid`` alone, other than the
readies, are listed below.

=======  ==========================  =======  ================================
Unit     Port                        Class    Control fields, qualifier or
                                              what the level holds
=======  ==========================  =======  ================================
wd_lq    ``lq_mhu_miss_idx``         payload  ``valid`` of ``dc_mhu_miss[0:1]``
                                              and ``sc_mhu_miss[0:1]``
wd_rvt   ``rvt_lq_ckpt_tails_next``  payload  ``valid`` of the recovery input
wd_rvt   ``rvt_sq_ckpt_tails_next``  payload  ``valid`` of the recovery input
wd_sq    ``sq_all_resolve``          valid    ``valid``, ``order_valid``
wd_dc    ``dc_mhu_resv``             valid    ``valid``, ``look_start``,
                                              ``look``, ``set``, ``sc_start``
wd_rvt   ``rvt_all_kill``            valid    ``recover``, ``flush``
wd_rvt   ``rvt_regs_evt``            valid    every field (event counts)
wd_eau   ``eau_regs_evt``            valid    every field (event counts)
wd_sq    ``sq_eau_to_cb``            valid    free count
wd_lq    ``lq_top_alloc_d``          level    ``ld_valid``, ``st_valid``, an
                                              allocation that has meaning
                                              only in a decode transfer
wd_sq    ``sq_top_alloc_d``          level    the same
wd_lsu   ``lsu_core_alloc_d``        level    the same
wd_lq    ``lq_top_tail_d``           level    tail pointer
wd_lq    ``lq_eau_sc_busy``          level    stack-cache read ports taken in
                                              the next cycle
wd_lq    ``lq_mhu_settled``          level    settled state of each entry,
                                              high for a free entry
wd_sq    ``sq_top_tail_d``           level    tail pointer
wd_sq    ``sq_dtlb_drained``         level    no store in flight for an sfence
wd_sq    ``sq_lq_drained``           level    no committed store and the commit
                                              buffer empty
wd_sq    ``sq_eau_inflight``         level    store-queue occupancy
wd_sq    ``sq_eau_empty``            level    store queue and commit buffer
                                              empty
wd_sq    ``cb_eau_probe_hit_d4``     level    answer to ``eau_cb_probe_d4``
wd_eau   ``eau_top_fed_tail_d``      level    tail pointer
wd_dtlb  ``dtlb_eau_gen``            level    current micro-TLB generation
wd_mhu   ``mhu_cache_miss_rsp``      level    ``accepted``, the answer to a
                                              miss request
wd_regs  ``regs_all_ctrl``           level    ``early_en``, ``elim_en``
=======  ==========================  =======  ================================

The earlier rule took the qualifiers of a struct to be its ``valid`` field if
it had one, and otherwise all of its one-bit fields. Against it the table
adds ``order_valid`` of ``sq_all_resolve`` and the four event fields of
``dc_mhu_resv`` as control outputs of class valid, and every other output
keeps its class.

The core leaves reset in machine mode, so the privilege input is held there.
The DTLB and the early address unit keep the privilege in a flop reset to
machine mode and take any other value as a change of translation regime. With
every input at 0 (user mode) the DTLB netlist raised ``dtlb_eau_flush.valid``
in the first idle cycle. The RTL source does the same on that input, so the
flush is a regime change and not a reset fault.

The check fails on any unknown control bit, a valid, request or ready that is
not low where the table above requires it, a width mismatch, a build error, a
simulation that ends without a verdict or a missing netlist. Icarus is
limited to 6 GB of virtual memory (``GATE_MEMORY_GB``).

The check was run on a copy of the stack-cache netlist in which the reset pin
of every flop was tied high. It failed, with valid and ready outputs unknown
and a ready output high in reset. Under the earlier rule, which required
valids only to be known, it also failed on a copy of the register-block
netlist with the set pin of ``early_en_q`` tied high (``regs_all_ctrl.early_en``
unknown) and on a copy of the reduced store-queue netlist with the reset pin
of bit 0 of the tail pointer tied high (``sq_top_tail_d``, ``sq_eau_inflight``
and ``sq_eau_empty`` unknown). Two faults were planted in copies of the
full-size register-block netlist, each in the flop of ``regs_core_rsp.valid``.
With the flop's reset and set pins swapped, so that it resets to 1, the check
failed on that valid in all 8 reset cycles. With its data input tied high, it
failed in all 16 idle cycles. Both copies passed under the earlier rule, which
required valids only to be known, and the unmodified netlist passes.

A copy of the reduced data-cache netlist (``WAYS`` 4, RTL of commit d84a58c)
was made with the reset and set pins of the ``look_start`` flop swapped, so
that it resets to 1. The check failed on ``dc_mhu_resv.look_start`` in all 8
reset cycles. The same copy passed the bench of the earlier rule, which took
that field as payload, and the unmodified netlist passes.

7.2 Top-level test on a netlist
-------------------------------

``syn/run.sh gate-test <unit> <test>...`` builds the top-level testbench on
the full build (combination 111) with one unit's netlist in place of its RTL.
The unit's source file in a copy of the RTL is replaced by the netlist, in
which Yosys first replaces every cell by its Liberty function. The
RAM macros keep the models of ``syn/wd_macros_sim.v``. Binds into the unit
are left out, and so is any bound checker that reads inside the unit's
instance by name (``wd_lsu_checker`` for the two caches). Binds into the
unit's submodules (``wd_cb`` in the store queue, ``wd_fed`` in the early
address unit, ``wd_lq_order`` in the load queue) stay in the bind file but
find no instance, because the netlist keeps them under names of its own
(``wd_cb$wd_sq.u_cb``). Line coverage is not collected.

Yosys writes each port connection of such a submodule on one line. Lines
longer than 10,000 characters are broken after every element of a
concatenation, because Verilator refuses a line of more than 40,000
preprocessor tokens. The load queue's connections of its 14,336-bit entry
data were refused before this step was added.

The netlist keeps no parameters, but the top passes its build options to most
units. slang elaborates the unit alone (with ``GATE_SLANG``) and the unit's
instance in the full build, and the run stops if any port parameter differs
between the two. The parameters are then declared again in the converted
module with the values the netlist was built with, so that the top's
overrides resolve. A test at another combination is refused, because the
unit netlists of ``make synth`` are built for the full one.

The test was run on copies of the stack-cache netlist with bit 0 of the data
of read port 0's response tied to a constant. Tied to 1, ``early_stack_d6``
failed on 300 loads. Tied to 0, it passed, because every value that test
stores has its three low bits clear, so that test alone does not show a
stuck-at-0 fault in those bits.

The PDK's Verilog cell models are not used in Verilator. With them, the
stack-cache netlist raised its snoop response valid one cycle before the RTL
did, seen when both were run side by side in ``programs``, and ``programs``
and ``snoop_stress`` failed on the exclusive-fill assertion of the
miss-handling checker. Small Verilator tests of single flop cells driven from
RTL flops showed no such shift, so the cause was not isolated. It is taken to
be an ordering race of the UDP flop models in Verilator, not a fault of the
netlist, because the RTL passed both tests in the side-by-side build and the
Liberty-derived netlist passes them (section 7.3).

7.3 Results
-----------

The checks below ran on the unit netlists of one ``make synth`` run of the
RTL of commit 84f584c, with no other change, and on the tracker's netlist of
commit 09c7396 (``SYNTH_KEEP=1 make synth``, section 8.1.1). Each netlist was
checked with the RTL snapshot of its own run. The reset checks are listed
below. Wall time is that of the whole command, bench and Icarus build
included, and memory is the peak resident size of its largest process
(``/usr/bin/time -v``), on a machine shared with the synthesis run, layouts
and testbench builds. The control fields are given as valid, ready and level
fields.

=========  =======  =======  ============  ======  =====  ======
Unit       RTL      Cells    Control       Result  Wall   Memory
                             fields                time
=========  =======  =======  ============  ======  =====  ======
wd_rvt     84f584c  390,377  19 (19, 0,    pass    104 s  3.9 GB
                             0)
wd_rvt     09c7396  381,288  19 (19, 0,    pass    67 s   3.8 GB
                             0)
wd_lq      84f584c  298,290  35 (21, 3,    pass    70 s   3.0 GB
                             11)
wd_mhu     84f584c  207,395  55 (45, 4,    pass    41 s   2.1 GB
                             6)
wd_sq      84f584c  199,221  32 (16, 2,    pass    41 s   2.0 GB
                             14)
wd_eau     84f584c  86,110   29 (28, 0,    pass    17 s   0.9 GB
                             1)
wd_sc      84f584c  69,274   12 (9, 3, 0)  pass    27 s   0.7 GB
wd_dtlb    84f584c  55,731   9 (8, 0, 1)   pass    16 s   0.6 GB
wd_dc      84f584c  44,778   19 (15, 4,    pass    10 s   0.5 GB
                             0)
wd_regs    84f584c  10,308   4 (2, 0, 2)   pass    3 s    0.2 GB
=========  =======  =======  ============  ======  =====  ======

The bench was first refused for the store queue, because its output
``sq_lq_drained`` (no committed store, commit buffer empty) had no row in the
port-class table and no row in the Interface Specification (section 10.4).
It was added to both as a level, and the store queue then passed with one
level field more than before. The joined block netlist was not checked,
because Icarus passed 14 GB building that of an earlier run.

The top-level tests on the same netlists are listed below. Each unit ran the
tests of its row in the earlier tables, so that the results compare, on the
full build with two compile jobs and with no other testbench build of these
runs beside it. Wall time and memory are measured as above, Verilator build
included.

=============  ===========================================  ===========  ==========  =======
Netlist        Tests                                        Result       Wall time   Memory
=============  ===========================================  ===========  ==========  =======
``wd_regs``    ``ctrl_writes``, ``early_stack_d6``          pass         4.5 min     1.8 GB
``wd_dc``      ``dcache_hit_latency``, ``evict_then_miss``  pass         5.7 min     1.8 GB
``wd_dtlb``    ``tlb_regimes``, ``sfence_remap``            pass         6.8 min     1.9 GB
``wd_sc``      ``early_stack_d6``, ``snoop_stress``         pass         8.4 min     2.0 GB
``wd_eau``     ``early_stack_d6``,                          pass         7.7 min     2.5 GB
               ``fed_overflow_recover``
``wd_mhu``     ``snoop_stress``, ``evict_then_miss``        pass         12.7 min    5.0 GB
``wd_sq``      ``forward_bytes``                            pass         11.5 min    4.7 GB
``wd_lq``      ``snoop_replay``                             pass         11.8 min    7.2 GB
``wd_rvt``     ``four_sp_updates`` (netlist of 09c7396)     pass         16.0 min    9.8 GB
=============  ===========================================  ===========  ==========  =======

The tracker netlist of commit 84f584c was replaced in its run folder by that
of commit 09c7396 before its test could start, so the tracker test ran on
the newer netlist, with the RTL snapshot of its run for the other units. It
committed 555 uops with 176 eliminated and checked 140 loads at commit, as
on the netlist of commit d84a58c, and the same binary then also passed
``early_stack_d6``, ``recover_sp_unknown`` and ``csrrw_sp_trap``, run
directly.

The load-queue build was stopped from outside the run three times while
Verilator held 7.2 GB, to keep the machine from running out of memory. The
first stop came after 16.7 minutes, with 0.5 GB left beside the detailed
routing of a layout at 11.3 GB and a timing run at 4.7 GB, the second after
9.7 minutes, with 57 MB left beside a detailed routing at 11.6 GB that
started with the build, and the third after 11 minutes, with 1.2 GB left
beside the elaboration runs of a CI run. The fourth build ran while no
layout was running and passed (table above). The same binary then also
passed ``dcache_hit_latency``, with every hit returned in 4 cycles,
``lq_order_four`` and ``store_load_replay``, run directly.

The earlier reset checks under the rule of section 7.1 are listed below.
Every netlist was built from the RTL of commit d84a58c. The full-size
load-queue netlist is the output of ``make synth`` and the register block's
that of ``syn/run.sh unit wd_regs``. A reduced netlist is the output of
``WD_REDUCED=1 syn/run.sh unit`` at the layout size of ``syn/config.mk``,
checked with the same parameters given to slang (``GATE_SLANG``). The
control fields are given as valid, ready and level fields.

=========  ==========================  =======  ============  ======  =====  ======
Unit       Netlist                     Cells    Control       Result  Wall   Memory
                                                fields                time
=========  ==========================  =======  ============  ======  =====  ======
wd_lq      full size                   297,136  35 (21, 3,    pass    53 s   3.1 GB
                                                11)
wd_regs    full size                   10,308   4 (2, 0, 2)   pass    2 s    0.2 GB
wd_lq      reduced, ``ENTRIES`` 8      52,600   35 (21, 3,    pass    7 s    0.6 GB
                                                11)
wd_sq      reduced, ``ENTRIES`` 4,     29,067   31 (16, 2,    pass    4 s    0.3 GB
           ``CB_DEPTH`` 1                       13)
wd_rvt     reduced,                    29,734   15 (15, 0,    pass    4 s    0.3 GB
           ``TRACK_ALL_GPRS`` 0,                0)
           ``NUM_CKPT`` 1,
           ``DECODE_SLOTS`` 2,
           ``LEARN_PORTS`` 3
wd_mhu     reduced, ``MSHR_DEPTH`` 1,  52,036   55 (45, 4,    pass    9 s    0.6 GB
           ``WB_DEPTH`` 2                       6)
wd_eau     reduced, ``UTLB_DEPTH`` 4,  30,516   29 (28, 0,    pass    6 s    0.4 GB
           ``EIQ_DEPTH`` 8,                     1)
           ``FED_DEPTH`` 8
wd_sc      reduced, ``SETS`` 8         28,495   12 (9, 3, 0)  pass    6 s    0.3 GB
wd_dtlb    reduced, ``ENTRIES`` 24     29,996   9 (8, 0, 1)   pass    5 s    0.4 GB
wd_dc      reduced, ``WAYS`` 4         27,782   19 (15, 4,    pass    4 s    0.3 GB
                                                0)
=========  ==========================  =======  ============  ======  =====  ======

The register block has no reduced size. The reduced miss-handling netlist
has 52,036 cells, above the 33,009 that ``syn/config.mk`` lists for that size
and above the 40,000 cells of one layout. The cause was not looked into.

The earlier runs below used the earlier rule of section 7.1, on netlists of
older RTL, whose commit is given in the RTL column. A routed netlist is the
final netlist of a layout, and the reduced stack-cache and store-queue
netlists came from the synthesis step of their layout runs.

=========  ======================  =======  ============  ======  =====  ======  =======
Unit       Netlist                 Cells    Control       Result  Wall   Memory  RTL
                                            fields                time
=========  ======================  =======  ============  ======  =====  ======  =======
wd_regs    routed                  11,419   4 (2, 0, 2)   pass    7 s    0.2 GB  99407a4
wd_sc      synthesis               68,267   12 (9, 3, 0)  pass    40 s   0.7 GB  5beda91
wd_sc      routed, ``SETS`` 8      30,823   12 (9, 3, 0)  pass    14 s   0.3 GB  5beda91
wd_sq      synthesis               198,190  30 (15, 2,    pass    66 s   2.0 GB  5beda91
                                            13)
wd_mhu     synthesis               198,472  23 (13, 4,    pass    202 s  2.0 GB  1144937
                                            6)
wd_mhu     synthesis, reduced      37,686   23 (13, 4,    fail    11 s   0.4 GB  1144937
                                            6)
wd_dc      synthesis               43,760   15 (11, 4,    pass    19 s   0.5 GB  b2b3d6a
                                            0)
wd_eau     synthesis               85,229   29 (28, 0,    pass    31 s   0.9 GB  5beda91
                                            1)
wd_dtlb    synthesis               55,639   9 (8, 0, 1)   pass    26 s   0.6 GB  5beda91
wd_rvt     synthesis               383,820  19 (19, 0,    pass    234 s  3.9 GB  5beda91
                                            0)
=========  ======================  =======  ============  ======  =====  ======  =======

The reduced miss-handling netlist (``MSHR_DEPTH`` 1, ``WB_DEPTH`` 2) of
commit 1144937 failed. From the first idle cycle it raised
``mhu_all_wake.valid`` in every cycle, with an MSHR index that counted up
through the 4-bit range, and it raised the coherence requests, the fills, the
L2 snoop response and the L2 acknowledge. Only one flop changed at that clock
edge (the L2 response ready), so the valids came from the unit leaving reset
and not from new state. The RTL at the same sizes passed the same bench in
Verilator, with zero and with random initial values. ``wd_mhu_mshr`` and its
pick block ``wd_mhu_arb`` keep the entry array, the pick vectors and the
4-bit indices at 16 MSHRs at every size, and wrote only the first
``ENTRIES`` entries after reset. The other entries were flops reset to 0 that
then held. Synthesis removed them (30 entry flops remained) and the logic
that reads them took them as other than 0, so the pick vectors saw wakes and
requests in the unbuilt MSHRs. The MSHR and writeback entries past
``ENTRIES`` are now written with their reset value in every cycle, so that
synthesis ties them to 0, and the reduced netlist passes since commit
e8f4397.

The routed register-block netlist was built from a snapshot in which the
register block's sources are those of 5beda91. No netlist of the reduced
tracker's layout was kept, so its routed netlist has not been checked. The
joined block netlist was not checked, because Icarus passed 14 GB building
it.

The top-level tests on netlists of the RTL of commit d84a58c, from
``make synth``, are listed below. Each ran on the full build with two compile
jobs, beside no other testbench build of the run. Wall time and peak memory
are those of the whole command, build included, and the other units are
those of the same RTL snapshot.

=============  ======================================  ===========  ==========  =======
Netlist        Test                                    Result       Wall time   Memory
=============  ======================================  ===========  ==========  =======
``wd_rvt``     ``four_sp_updates``                     pass         19.1 min    10.3 GB
``wd_sq``      ``forward_bytes``                       pass         15 min      not kept
``wd_lq``      ``snoop_replay``                        pass         16 min      not kept
=============  ======================================  ===========  ==========  =======

``four_sp_updates`` was chosen for the tracker because its groups hold four
dependent sp updates, which run through the in-group chain and the T2 add of
every slot, and its loads are resolved early from the tracked sp. It
committed 555 uops with 176 eliminated and checked 140 loads at commit. The
same binary then also passed ``early_stack_d6``, ``recover_sp_unknown`` and
``csrrw_sp_trap``, run directly.

``forward_bytes`` was chosen for the store queue because it forwards bytes
of older stores, some crossing a doubleword, which is the store queue's own
search and the path of the earlier rotation fault. Its build was stopped by
the kernel for memory (signal 9 in Verilator, at 4.9 GB) after 8.7 minutes,
when the detailed routing of a layout started beside it reached 15 GB. A
second run, beside a CI run and no layout, passed. ``snoop_replay`` was chosen for the load queue because it
replays a performed load on a snoop invalidation, the load queue's own
ordering job. It ran later, beside a CI run and no layout, and passed; its
peak memory was not recorded.

The earlier runs below used netlists of older RTL. The last three rows ran on
the netlists of the earlier reset-check table, with the RTL of commit 1144937
for every other unit (``GATE_RTL``), which differs from 5beda91 only in units
other than the one replaced and in a type added to ``wd_pkg``. The other
rows use netlists of earlier ``make synth`` runs.

=============  ===========================================  ===========  ==========  =======
Netlist        Tests                                        Result       Wall time   Memory
=============  ===========================================  ===========  ==========  =======
``wd_regs``    ``ctrl_writes``, ``early_stack_d6``          pass         8.5 min     1.2 GB
``wd_dc``      ``dcache_hit_latency``, ``evict_then_miss``  pass         12.1 min    1.4 GB
``wd_dtlb``    ``tlb_regimes``, ``sfence_remap``            pass         31.6 min    1.7 GB
``wd_sc``      ``early_stack_d6``, ``snoop_stress``         pass         29.5 min    1.7 GB
``wd_eau``     ``early_stack_d6``,                          pass         14.9 min    2.6 GB
               ``fed_overflow_recover``
``wd_mhu``     ``snoop_stress``, ``evict_then_miss``        pass         26.4 min    4.7 GB
``wd_sq``      ``forward_bytes``                            fail         26.8 min    4.8 GB
``wd_lq``      ``dcache_hit_latency``                       pass         27.2 min    7.5 GB
``wd_rvt``     ``early_stack_d6``                           not built    30.5 min    8.9 GB
=============  ===========================================  ===========  ==========  =======

The stack-cache netlist had earlier also passed ``programs``.

The store-queue netlist failed ``forward_bytes`` with 105 result errors, each
a load that read 0 where an older store had written bytes. The RTL passes the
same test. To find the first difference, the store queue's ports were
recorded every cycle in the RTL run and its inputs were replayed into the
netlist in Icarus with the PDK's cell models. The netlist first differed in
cycle 315, on the forwarding response, and then on the commit-buffer writes.
The cause is ``rotate_to_lane`` of the store-queue package, which aligns the
data of a store issue to its byte lanes. It reads lane ``8*(3'(lane) -
offset)``, an expression sized at 32 bits by the constant 8, so for a lane
below the offset the index is negative and out of range. Yosys reads those
bytes as X, while Verilator truncates the index to 6 bits and gets the
intended rotation. In the netlist a store that crosses a doubleword therefore
loses the bytes that wrap to the low lanes. In the failing case a 4-byte store
of ``0xe9000000`` at offset 5 (entry 4, cycle 299) wrote 0 where the RTL
writes ``0xe9`` to lane 0. ``rotate_from_lane`` has the same form, with the
index too large for a lane at or past ``8 - offset``, but the atomic path that
uses it needs none of those lanes for a naturally aligned access. Both
functions now hold the source lane in a 3-bit variable, so that it wraps. A
netlist of the two functions alone (Yosys ``synth`` of a wrapper module,
simulated in Icarus against the intended rotation at 200 values and every
offset) gives 175 errors with the old functions and none with the new. The
store queue was then synthesized again on the fixed RTL (commit 69d8358,
198,611 cells). That netlist passes ``forward_bytes`` in the full build
(``syn/run.sh gate-test wd_sq forward_bytes``) and the reset check (30
control fields: 15 valid, 2 ready, 13 level).

The first load-queue build stopped in Verilator after 3.1 minutes on the long
connection lines. With the line break of section 7.2 it built, and
``dcache_hit_latency`` passed with every hit returned in 4 cycles. The same
build then also passed ``lq_order_four``, ``snoop_replay`` and
``store_load_replay``, run directly from its testbench binary. Verilator held
up to 7.5 GB while building the load-queue netlist, and 8.9 GB for the
tracker before it was stopped, so those builds need about 10 GB free. The
tracker build was stopped from outside the run by a termination signal, in
Verilator after 26 minutes, while the machine was short of memory beside a
layout. The tracker netlist of commit d84a58c later built beside no layout,
with Verilator at 10.3 GB, and passed (first table of this section).

8. Synthesis and layout
=======================

8.1 Synthesis
-------------

``make synth`` synthesizes each unit as its own top from ``syn/config.mk``
and the block's ``syn/constraint.sdc``, joins the unit netlists under the
block, and times the block before placement at the slow (WC) and fast (BC)
corners, data pins only. ``syn/run.sh unit <top>`` synthesizes and times one
unit alone, and ``syn/run.sh sta`` times the last block netlist again.

8.1.1 Port budgets
~~~~~~~~~~~~~~~~~~

Every net at a unit port has one boundary time, the time after the clock
edge by which it has settled. The driving unit has the boundary time from
its flops to the port, and every reading unit has the rest of the period, so
the two shares of a path between units add up to exactly one period. A unit
that passes a net from an input to an output in the same cycle is left the
difference of the two boundary times. Port delays are measured from the
clock arrival at a flop of the unit. The figures are listed below.

=============================  ============================================================
Item                           Value
=============================  ============================================================
boundary time, default         800 ps
core, page walker and L2       inputs settle at 750 ps, outputs are due at 1,750 ps
named port groups              180 ps to 2,050 ps, each with its reason in the constraint file
minimum delay                  35 ps at every input, and every output held 35 ps
driving cell                   ``BUFx2_ASAP7_75t_R`` at every input
output load                    3.898 fF at every output
=============================  ============================================================

The named groups cover the nets that a unit forms late or passes through:
the decode handshake and allocation (from the decode group at 750 ps), the
kill (its recovery and ROB tag fields at 950 ps, its checkpoint tails at
1,300 ps), the commit-buffer probe (600 ps out of the early address unit,
1,350 ps back from the store queue), the early data-cache load and its
index, the E3 requests formed from the DTLB response, the MHU's miss
response, which passes the caches' miss requests through, and the
coherence requests, which pass the L2 snoop through. The boundary times
were first chosen per port bus from unit netlists timed with zero port
delays.

A bus whose fields settle at different times, or feed logic of different
depth, has a boundary time for each field (``set_boundary_bits`` and
``set_boundary_lanes`` in the constraint file). The fields were found on
the unit netlists of the run below, each unit timed with the table. For
every port bit the worst WC slack was read from flops to the output, from
the input to flops and from the input to outputs, with the other two kinds
of path cut, and the bits were grouped by field. That analysis was run by
hand and is not kept in the tree.

The fields with their own boundary times are listed below. The driver
column is the latest WC arrival at the driving unit's port, and the reader
column is the latest boundary time at which every reading unit still meets
WC setup. The block column is the WC slack of the worst path through the
field in the joined block.

====================  =========================  ========  ========  ========  ===========
Net                   Field (bits)               Boundary  Driver    Readers   Block
====================  =========================  ========  ========  ========  ===========
``rvt_all_kill``      tails (0 to 19)            1,300 ps  1,232 ps  1,421 ps  +207.5 ps
``sq_all_resolve``    valid (62)                 1,850 ps  1,720 ps  2,015 ps  +398.8 ps
``sq_all_resolve``    address, bytes (0 to 47)   1,050 ps  784 ps    1,299 ps  +1,122.6 ps
``sq_all_resolve``    other fields (48 to 61)    1,300 ps  923 ps    1,401 ps  +648.0 ps
``sq_lq_fwd_rsp_e4``  valid (151, 303)           600 ps    222 ps    936 ps    +741.4 ps
``sq_lq_fwd_rsp_e4``  byte valid (135 to 150,    800 ps    593 ps    1,016 ps  +454.6 ps
                      287 to 302)
``sq_lq_fwd_rsp_e4``  waited store (0 to 5,      1,080 ps  989 ps    1,172 ps  +196.7 ps
                      152 to 157)
``sq_lq_fwd_rsp_e4``  data and data wait         1,000 ps  788 ps    1,256 ps  +536.6 ps
``sq_lq_data``        every bit                  1,157 ps  1,145 ps  1,169 ps  +274.0 ps
``sc_mhu_victim``     valid (552)                217 ps    208 ps    226 ps    +23.6 ps
``sc_mhu_victim``     other fields (0 to 551)    400 ps    329 ps    1,338 ps  +1,228.9 ps
``mhu_sc_coh_req``    every bit                  1,600 ps  1,423 ps  2,344 ps  +1,021.7 ps
``mhu_all_nc_rsp``    every bit                  1,400 ps  884 ps    1,980 ps  +1,111.3 ps
``dc_lq_rsp_e4``      MSHR, pipe 0 (135 to 138)  1,110 ps  1,039 ps  1,126 ps  not run
``dc_lq_rsp_e4``      miss accepted, pipe 0      1,190 ps  1,041 ps  1,203 ps  not run
                      (139)
``dc_lq_rsp_e4``      MSHR, pipe 1 (278 to 281)  1,170 ps  1,039 ps  1,183 ps  not run
``dc_lq_rsp_e4``      miss accepted, pipe 1      1,245 ps  1,041 ps  1,259 ps  not run
                      (282)
``sc_lq_rd_rsp``      MSHR, pipe 0 (135 to 138)  1,080 ps  1,039 ps  1,091 ps  not run
``sc_lq_rd_rsp``      miss accepted, pipe 0      1,150 ps  1,041 ps  1,161 ps  not run
                      (139)
``sc_lq_rd_rsp``      MSHR, pipe 1 (278 to 281)  1,125 ps  1,039 ps  1,140 ps  not run
``sc_lq_rd_rsp``      miss accepted, pipe 1      1,215 ps  1,041 ps  1,229 ps  not run
                      (282)
``dc_cb_wr_rsp``      miss accepted, MSHR        1,300 ps  1,058 ps  1,766 ps  not run
                      (0 to 4)
``sc_cb_wr_rsp``      miss accepted, MSHR        1,300 ps  1,060 ps  1,744 ps  not run
                      (0 to 4)
====================  =========================  ========  ========  ========  ===========

The store resolution's valid bit follows the kill's tails through about
420 ps of the store queue and is read only by the early address unit, so
its driver figure holds for tails at 1,300 ps. The load queue reads the
tails directly and gives their reader figure. The store-data wake
(``sq_lq_data``) passes the DTLB response's valid bit through the store
queue. The DTLB drives its store-pipe response from flops, so
``dtlb_sq_rsp`` settles at 480 ps and the wake at 1,040 ps, which leaves the
store queue a window of 560 ps for a path of 452 ps and the load queue
about 120 ps more than the wake took before placement. The MHU passes the L2
response through to ``mhu_all_nc_rsp`` and forms the stack cache's
coherence request from its flops late in the cycle. The data cache passes
its own coherence request on to ``dc_cb_wr_ready``, and the top gates the
commit-buffer write to the MHU with that ready. The MHU reads the gated write
with more than 490 ps to spare, so the chain settles late:
``mhu_dc_coh_req`` at 1,430 ps, ``dc_cb_wr_ready`` at 1,730 ps and
``cb_mhu_dc_write`` at 1,780 ps. The L2 snoop then has 680 ps through the
MHU. The data cache wires its fill completion from the fill request, and
the MHU reads the completion with about 800 ps to spare, so
``dc_mhu_fill_done`` settles at 1,150 ps.

The caches pass the miss acceptance and MSHR number of the MHU's miss
response on to their read and write responses through one or two gates.
Placement adds an input buffer and an output buffer at every port, and on a
path this short the buffers and their wires take longer than the gates, so
a feed-through window of a cache should be at least its WC delay before
placement plus 200 ps. The write responses' fields have 1,300 ps, which
meets that rule. Their only reader is the store queue, because the MHU
reads just the done and valid bits. The read responses' fields also feed
the load queue's near search in the same cycle, so each was moved only as
far as the load queue allows with at least 10 ps to spare. Of their
windows (80 to 245 ps) only that of bit 282 of the data cache meets the
rule, and the others need a change of the RTL on one side. The block
column was not run for these fields.

The feed-throughs of the two caches that stay below the rule are listed
below, with the unit that keeps each window from growing.

==========================================  ==========  ==========  ==============================
Path                                        Window      WC delay    Limited by
==========================================  ==========  ==========  ==============================
``mhu_dc_miss_rsp`` to ``dc_lq_rsp_e4``     110 to      38.6 to     load queue's near search
(135 to 139, 278 to 281), 1 level           190 ps      40.6 ps
``mhu_sc_miss_rsp`` to ``sc_lq_rd_rsp``     80 to       38.6 to     load queue's near search
(135 to 139, 278 to 282), 1 level           215 ps      40.6 ps
``mhu_dc_coh_req`` (bit 42) to              300 ps      282.3 ps    MHU, by the L2 snoop's path at
``dc_cb_wr_ready``, 6 levels                                        the input (680 ps)
``eau_sc_rd_kill`` to ``sc_mhu_miss``       120 ps      93.0 ps     early address unit and MHU
(bits 40, 81), 2 levels
==========================================  ==========  ==========  ==============================

The units timed alone with these budgets are listed below. The netlists are
those of one ``make synth`` run at commit 84f584c, except the tracker's,
which was synthesized again after the change to its T2 add described below
(``SYNTH_KEEP=1 make synth`` at commit 09c7396). No other unit's RTL changed
between the two. Synthesis takes only the clock period from the constraint
file, so the netlists do not depend on the port budgets. Each unit netlist
was timed again with ``syn/sta.tcl`` and the new file, as
``syn/run.sh sta <unit>`` does after ``make synth``. After the cache
feed-through fields above were moved, the data cache, the stack cache, the
load queue and the store queue were timed again with the present file. The
other five units have none of the changed port bits connected (the MHU's
netlist uses only the done and valid bits of the write responses), so their
rows come from the earlier file. Setup is met at BC in every unit, with
+80.8 ps in ``wd_dc``, +62.2 ps in ``wd_sc``, +121.6 ps in ``wd_lq`` and
+240.4 ps in ``wd_sq``.

============  =========  =========  ========  ========  ==========================================
Unit          Cells      WC setup   WC hold   BC hold   Worst WC path
============  =========  =========  ========  ========  ==========================================
``wd_rvt``    381,288    +19.6 ps   +40.1 ps  +12.1 ps  ``core_rvt_flush`` to ``rvt_all_kill``
                                                        (recovery field), 4 levels
``wd_lq``     298,290    +10.7 ps   +26.7 ps  +12.2 ps  ``sc_lq_rd_rsp`` (MSHR, pipe 0) to the
                                                        near search (``near_tag_q``), 33 levels
``wd_sq``     199,221    +11.8 ps   +21.9 ps  +13.7 ps  ``dtlb_sq_rsp`` to ``sq_lq_data``, 9 levels
``wd_mhu``    207,395    +9.2 ps    +33.9 ps  +13.7 ps  ``sc_mhu_victim`` (valid) to
                                                        ``load_owed_line_q``, 51 levels
``wd_eau``    86,110     +29.8 ps   +21.7 ps  +13.7 ps  ``rvt_eau_kill`` to ``eau_lq_dc_req``,
                                                        7 levels
``wd_sc``     69,274     +8.9 ps    +20.3 ps  +12.1 ps  fill phase flop to ``sc_mhu_victim``
                                                        (valid), 3 levels
``wd_dc``     44,778     +17.7 ps   +20.3 ps  +6.4 ps   ``mhu_dc_coh_req`` to ``dc_cb_wr_ready``,
                                                        6 levels
``wd_dtlb``   55,731     +526.6 ps  +20.3 ps  +13.5 ps  flop to ``dtlb_sq_rsp``, 2 levels
``wd_regs``   10,308     +140.7 ps  +44.9 ps  +12.1 ps  flop to ``regs_all_ctrl``, 2 levels
============  =========  =========  ========  ========  ==========================================

The rows above were timed before the coherence chain, the data cache's
fill completion and the DTLB's store-pipe response moved to their present
times, and the full-size netlists have not been timed with the present
file. The reduced netlists of the layouts (``syn/run.sh unit <top>`` with
``WD_REDUCED=1``) timed with it before placement meet WC setup:
``wd_mhu`` +16.2 ps (``lq_mhu_nc_req`` to ``mhu_lq_nc_ready``), ``wd_dc``
+40.1 ps (``mhu_dc_coh_req`` to ``dc_cb_wr_ready``), ``wd_sq`` +99.7 ps
and ``wd_dtlb`` +306.6 ps.

The first netlist of the tracker missed WC setup by 37.3 ps, alone and in
the joined block, from its learn flops through the learn match and the T2
add to ``rvt_core_elim_t2``, the block port ``lsu_core_elim_t2``, which is
due at 1,750 ps so that the core keeps 30 % of the period. Each T2 slot
matched the learns on all four flopped ports ahead of its head select, and
the learned value entered a carry-save layer ahead of the carry-propagate
add. Each slot now selects its head first and matches the learns on that
one entry, and the delta and the prefix sum, which no learn changes, are
added before the root value. A Yosys miter of one slot before and after the
change reduced to a constant trigger, and the same miter with a planted
fault was satisfiable. With the new netlist the path is no longer among the
tracker's 20 worst paths, which range from +19.6 ps to +72.5 ps.

Two windows are narrow. The stack-cache victim's valid bit has 18 ps
between the two units (+23.6 ps in the joined block), so the stack cache
and the MHU keep about 9 ps each. Wire delay after placement can exceed
these margins, and the path needs a shorter route from the victim's valid
bit to the owed snoop line in the MHU. The store-data wake had a window of
24 ps in the units timed above, and the load-queue layout of section 8.2
missed on it, so the DTLB's store-pipe response was moved to 480 ps as
described above.

The joined block with the new tracker netlist has 1,352,421 cells and WC
setup +23.6 ps, BC setup +595.3 ps, WC hold +23.1 ps and BC hold +12.1 ps.
Its worst paths run from the stack cache's fill phase through the MHU to
``load_owed_line_q`` (54 levels, +23.6 ps) and into the load queue's near
search (55 levels, +103.8 ps), and the worst path into the tracker has
+618.9 ps. The timing inside ``make synth`` was stopped for memory while a
layout was in detailed routing, and ``syn/run.sh sta`` on the same netlist
then gave these figures with a complete report. The joined block has not
been timed after placement, because the units are laid out alone and at
reduced sizes.

8.1.2 Earlier runs
~~~~~~~~~~~~~~~~~~

The runs below used the earlier port budgets, in which every port had a
maximum delay of 750 ps on each side, 3,500 ps for a path between two
units, with minimum delays of 35 ps at inputs and -25 ps at outputs and no
load or driving cell.

The block figures below come from one ``make synth`` run at commit 62f9629,
which holds every RTL change up to the held-victim rule for load holds and
the store pipe's hold while an atomic completion waits. It took 1,843 s of
wall time (88 CPU minutes) with four unit runs at once, beside two layouts,
and the tracker and the load queue took the longest (1,399 s and 1,671 s).

=======================  ===========================================
Figure                   Block, full build, before placement
=======================  ===========================================
cells                    1,343,540
WC setup slack           +132.5 ps
BC setup slack           +648.8 ps
WC hold slack            +16.1 ps
BC hold slack            +16.6 ps
=======================  ===========================================

The worst setup path runs from the snoop slot of the miss-handling unit
through the MSHR next-state logic into the line register of the snoop owed
by an ended load hold (``load_owed_line_q``, 53 levels, +132.5 ps). The next
runs from the same snoop slot through the load queue's registered
invalidation into the near search (54 levels, +138.4 ps), and the next from
the tracker's learn flops through the T2 add to ``lsu_core_elim_t2`` (33
levels, +173.2 ps). The report lists the worst paths from ``core_lsu_recover``
and ``core_lsu_flush`` to any output. The worst is from the checkpoint number
of the recovery to a valid bit of ``lsu_core_result``, 11 levels with
+544.3 ps, and the flush reaches ``lsu_core_claim_d4`` in 9 levels
(+626.6 ps). Before the result kill bits were registered a cycle ahead, the
recovery path had 25 levels and -56.1 ps, and the path from the snoop slot
into the far search had 59 levels and -15.0 ps.

A later run of ``make synth``, on RTL identical to that of commit d84a58c
(the store queue with its completion block, and the MSHR table with its hold
and pick blocks), gave 1,341,476 cells, WC setup +173.2 ps, BC setup
+648.8 ps, WC hold +16.1 ps and BC hold +16.6 ps. It ran with two unit jobs
beside a layout, and the load queue's unit run was stopped once for memory
and run again. Its worst setup path runs from the tracker's learn flops to
``lsu_core_elim_t2`` (33 levels), and the next from the store queue's data
ready flags into the load queue's near search (54 levels, +179.5 ps). The
units alone were not timed again.

Earlier runs of the same target gave +173.2 ps (before the LR reservation
hold and the load install hold), -42.0 ps (after them, on a start condition
of the shared snoop hold that read the MSHR next state, since changed to
read registered state only, Interface Specification, section 7.1) and
+114.9 ps (with that change, on older netlists of the stack cache and the
data cache).

The units alone are listed below, timed by OpenSTA with ``syn/sta.tcl`` on
each unit netlist of the run above, with the unit's own port budgets (the
same timing as ``syn/run.sh unit``). Hold is met at both corners in every
unit.

==================  =========  ==========  ==============  ==================================================
Unit                Cells      Area (um2)  WC setup alone  Worst path alone
==================  =========  ==========  ==============  ==================================================
``wd_rvt``          383,820    46,655      +173.2 ps       learn flop through the T2 add to
                                                           ``rvt_core_elim_t2``, 33 levels
``wd_lq``           297,136    34,543      +102.4 ps       ``sc_lq_rd_rsp`` to the ordering unit's far
                                                           search register (``far_tag_q``), 36 levels
``wd_sq``           199,419    24,307      +324.6 ps       ``eau_cb_probe_d4`` to ``cb_eau_probe_hit_d4``,
                                                           15 levels
``wd_mhu``          198,412    24,171      +175.4 ps       snoop slot to the owed load-hold line
                                                           (``load_owed_line_q``), 53 levels
``wd_eau``          85,229     10,923      +300.0 ps       ``core_eau_dec_uop_d`` to ``eau_top_fed_tail_d``,
                                                           18 levels
``wd_sc``           69,274     12,148      +714.1 ps       ``eau_sc_rd_req`` to a data bank's read enable,
                                                           24 levels
``wd_dtlb``         55,639     7,685       +770.6 ps       ``lq_dtlb_req`` to ``miss_vpn_q``, 22 levels
``wd_dc``           44,277     20,651      +473.4 ps       ``mhu_dc_hold`` to the line state
                                                           (``state_q``), 27 levels
``wd_regs``         10,308     1,376       +1,295.3 ps     ``core_regs_req`` to ``rsp_data_q``, 10 levels
==================  =========  ==========  ==============  ==================================================

The reduced sizes of section 8.2 were also timed alone before placement with
``WD_REDUCED=1 syn/run.sh unit``, with hold met at WC and BC. Their WC setup
slacks are listed below.

============  ============
Unit          WC setup
============  ============
``wd_rvt``    +301.8 ps
``wd_mhu``    +551.6 ps
``wd_eau``    +342.1 ps
``wd_dtlb``   +808.8 ps
``wd_sc``     +859.9 ps
``wd_dc``     +750.5 ps
============  ============

The RAM macros in the joined netlist of ``make synth`` are listed below. It
contains no other macro instance.

=====================================  ==================================================  ======================  =====
Array                                  Wrapper instances                                   Macro                   Count
=====================================  ==================================================  ======================  =====
data-cache data, 4 banks of 1024 x 64  ``u_dc/g_bank[0..3].u_data``                        ``fakeram_256x64``      16
data-cache tags, load ports 0 and 1    ``u_dc/g_ld[0..1].u_tag``                           ``fakeram7_64x256``     2
data-cache tags, shared port           ``u_dc/u_tag_sh``                                   ``fakeram7_64x256``     1
stack-cache data, 2 copies of 8 banks  ``u_sc/u_data/g_copy[0..1].g_bank[0..7].u_ram``     ``fakeregfile_128x64``  16
of 128 x 64
=====================================  ==================================================  ======================  =====

The data cache's way count and the stack cache's set count became
parameters for the reduced layouts. The stack cache's parameter was proved
equivalent at full size by Yosys. The data cache's full-size netlist from
``syn/run.sh unit`` has 43,189 cells against 43,064 before, with the same
flops and macros. A Yosys equivalence check of the full size against the
earlier RTL did not finish in 20 minutes, so the full size rests on the
passing tests and an exhaustive comparison of the new pseudo-LRU functions
with the old ones.

8.2 Layout
----------

``make pnr`` lays out the units one at a time with the stock OpenROAD flow,
from one ``syn/config.mk`` and one ``syn/constraint.sdc``. A unit past 40,000
cells at full size is laid out at the reduced size that ``syn/config.mk``
gives as build parameters of the unit, and ``make synth`` keeps every unit at
full size. ``syn/layout_report.sh`` reads each run's reports and prints one
row a unit.

No entry count alone brings the tracker under 40,000 cells, so its reduced
build also narrows its own ports to two decode slots and three learn ports,
and its layout checks a narrower in-group chain and learn select than the
full size has. The miss-handling unit's reduced build has one MSHR, so the
selects across MSHRs are not laid out. The load queue at its smallest size
(8 entries) has about 50,000 cells, above 40,000. The stack cache keeps 8 of
its 32 sets (parameter ``SETS``), with its data banks in the platform's
64-row register file. The data cache keeps 4 of its 8 ways (parameter
``WAYS``), with every RAM in the macro shape of the full size, so its tag
macros keep their full width with the unused columns tied off and its layout
places the full tag RAM.

The layouts of the RTL of this tree with the port budgets of section 8.1.1
are listed below. They were made from the RTL before ``wd_lq`` and
``wd_dc_shared`` were split, which section 8.3 proves equivalent at the
laid-out sizes. Each ran with 30 % core utilization, 0.45 placement
density, clock buffers BUFx4 and BUFx8 and hold repaired to 30 ps at WC,
with detailed routing on 4 to 8 threads, one detailed routing at a time.
The constraint file changed between the runs, and the column "File" gives
the one each run took:

- A: before any field budget of section 8.1.1.
- B: with the field budgets, before those of the caches' read and write
  responses.
- C: with every field budget, before the coherence chain, the data
  cache's fill completion and the DTLB's store-pipe response moved to their
  present times.
- D: the present file.

The ports of ``wd_mhu``, ``wd_sc`` and ``wd_dc`` are not buffered from
file D on (``syn/config.mk``), because each of them passes nets from an
input to an output in the same cycle, and the runs before that placed a
buffer at every port. Slacks are in ps, and the last column gives the time
and peak memory of detailed routing.

===========  ===========================  ====  ======  ========  =====  ===  =======  ======  =======  ======  ===========
Unit         Build parameters             File  Cells   Area um2  Util.  DRC  WC       WC      BC       BC      Routing
                                                                              setup    hold    setup    hold
===========  ===========================  ====  ======  ========  =====  ===  =======  ======  =======  ======  ===========
``wd_rvt``   ``TRACK_ALL_GPRS 0``,        B     23,556  2,981.2   30.9%  0    +34.4    +41.8   +132.8   +27.4   15 min,
             ``NUM_CKPT 1``,                                                                                    10.9 GB
             ``DECODE_SLOTS 2``,
             ``LEARN_PORTS 3``
``wd_lq``    ``ENTRIES 8``, first run     C     54,128  6,378.8   30.9%  0    -73.2    +58.2   +50.8    +24.5   76 min,
                                                                                                                19.7 GB
``wd_lq``    ``ENTRIES 8``, second run    D     54,096  6,374.0   30.9%  0    -65.4    +64.9   +18.7    +27.8   66 min,
                                                                                                                20.3 GB
``wd_sq``    ``ENTRIES 4 CB_DEPTH 1``     C     30,716  3,699.8   31.3%  0    +31.5    +32.8   +253.5   +29.7   14 min,
                                                                                                                12.6 GB
``wd_mhu``   ``MSHR_DEPTH 1``,            B     58,644  6,782.6   31.4%  0    -60.8    +59.3   +106.2   +30.8   31 min,
             ``WB_DEPTH 2``, first run                                                                          21.8 GB
``wd_mhu``   ``MSHR_DEPTH 1``,            D     53,871  6,461.9   29.9%  0    +12.1    +41.1   +112.8   +27.9   57 min,
             ``WB_DEPTH 2``, second run                                                                         21.0 GB
``wd_eau``   ``UTLB_DEPTH 4 EIQ_DEPTH 8   B     33,278  4,223.2   31.7%  0    +11.1    +33.7   +114.7   +25.5   21 min,
             FED_DEPTH 8``                                                                                      14.3 GB
``wd_dtlb``  ``ENTRIES 24``               A     27,582  3,907.5   30.6%  0    +251.0   +32.9   +620.4   +26.7   42 min,
                                                                                                                12.4 GB
``wd_sc``    ``SETS 8``, first run        C     32,998  7,422.0   32.2%  0    -144.0   +39.2   -11.9    +18.5   26 min,
                                                                                                                17.0 GB
``wd_sc``    ``SETS 8``, second run       D     31,355  7,276.6   31.6%  0    -65.4    +39.4   +15.3    +18.5   53 min,
                                                                                                                16.4 GB
``wd_dc``    ``WAYS 4``, first run        B     37,164  14,310.2  31.6%  0    -87.4    +12.2   -13.3    +5.9    55 min,
                                                                                                                18.1 GB
``wd_dc``    ``WAYS 4``, second run       C     36,990  14,300.8  31.6%  0    -34.7    +50.7   +17.6    +31.0   20 min,
                                                                                                                19.2 GB
``wd_regs``  full size                    A     11,614  1,466.0   32.1%  0    +125.4   +38.5   +222.3   +30.1   22 min,
                                                                                                                4.7 GB
===========  ===========================  ====  ======  ========  =====  ===  =======  ======  =======  ======  ===========

Every run routed every net (0 open nets) with 0 DRC violations. Six units
meet every layout target: ``wd_rvt``, ``wd_sq``, ``wd_mhu`` (second run),
``wd_eau``, ``wd_dtlb`` and ``wd_regs``. The changes from file C to file D
touch no port of ``wd_rvt``, ``wd_eau`` or ``wd_regs``. They move
``dc_cb_wr_ready`` 80 ps later for ``wd_sq`` and ``dtlb_sq_rsp`` 220 ps
earlier for ``wd_dtlb`` and ``wd_sq``, and those two units have not been
laid out with file D. Their reduced netlists, timed before placement with
file D (``syn/run.sh unit <top>`` with ``WD_REDUCED=1``), meet WC setup
with +99.7 ps (``wd_sq``, from the head pointer to ``sq_lq_drained``) and
+306.6 ps (``wd_dtlb``, from a flop to ``dtlb_sq_rsp``). The data cache has
not been laid out with file D either. The first runs of ``wd_dtlb`` and
``wd_eau`` were stopped by the kernel's out-of-memory killer in detailed
routing while another layout or a netlist build ran beside them, and each
was run again from its global route.

The worst path of each run that misses is listed below. The number of
failing paths behind each was not counted.

- ``wd_sc``, first run: ``eau_sc_rd_kill`` (180 ps) to ``sc_mhu_miss``
  (300 ps) has a window of 120 ps, and the routed path takes 264 ps.
- ``wd_sc``, second run: ``lq_sc_rd_req`` (1,300 ps) through the tag
  compare of read port 1 to the read enable of a data macro. The path takes
  1,224 ps of the 1,159 ps left after the clock arrivals, of which three
  hold buffers take 118 ps and the macro's setup time 50 ps. Before
  placement it had 404 ps to spare.
- ``wd_dc``, first run: ``mhu_dc_miss_rsp`` (1,000 ps) to ``dc_cb_wr_rsp``
  (then 1,100 ps) has a window of 100 ps, and the routed path takes 187 ps,
  of which the input and output buffers of the ports take 81 ps.
- ``wd_dc``, second run: ``mhu_dc_fill`` (800 ps) to
  ``dc_mhu_fill_done`` (then 900 ps) has a window of 100 ps, and the routed
  path, an input buffer and one more buffer, takes 135 ps. File D gives
  that path 350 ps.
- ``wd_mhu``, first run: ``l2_mhu_snp`` (750 ps) through the snoop decode
  to ``mhu_dc_coh_req`` (then 1,350 ps) has a window of 600 ps, and the
  routed path takes 661 ps. In the second run, with 680 ps and no port
  buffers, the worst path is ``lq_mhu_nc_req`` to ``mhu_lq_nc_ready``, at
  +12.1 ps.
- ``wd_lq``, first run: the store-data wake ``sq_lq_data`` (then
  1,157 ps) through the near search to ``near_tag_q`` takes 1,382 ps of
  the 1,309 ps left after the clock arrivals. In the second
  run, with the wake at 1,040 ps, the worst path is the stack cache's miss
  acceptance of pipe 1 (``sc_lq_rd_rsp`` bit 282, 1,215 ps) through the near
  search to ``near_tag_q``, at -65.4 ps.

Placement puts a buffer at every port, so a path through a unit needs 150 to
200 ps more than before placement, while the windows were set from netlists
before placement. Without the buffers the MHU met its targets and the stack
cache's kill path left its worst place, but the stack cache still misses on
a path that enters at a port and ends at a data macro. A joined layout of the
block would place no buffer at these unit ports, and the joined block meets
timing before placement (section 8.1.1), but it has not been laid out.

Sizes below the defaults are built only for layout. They pass lint and
synthesis, but ``make test`` runs none of them, because the testbench and the
block checker assume the default sizes. Two probes outside the suite put a
reduced unit into a copy of the full block. The stack cache at 8 sets passed
12 stack-cache tests, and the data cache at 4 ways passed 23 tests, with the
block checker's way loop cut to 4 in that copy.

8.3 Equivalence of module splits
--------------------------------

Four modules were split to keep each under the house limit of logic lines,
and each split was checked against the module before it with Yosys
(``equiv_make``, ``equiv_simple -seq 2``, ``equiv_induct -seq 2`` and
``equiv_status -assert``), with both sides flattened, their asynchronous
resets mapped by ``async2sync`` and the moved registers renamed to their old
hierarchy. In the load-queue runs marked "cut", the unchanged submodules
(``wd_lq_pipe``, ``wd_lq_order``, ``wd_lq_result`` and ``wd_lq_nc``) were read
as black boxes and turned into ports of both sides by ``expose -evert``, so
their inputs are compared and their outputs are free. The checks were run by
hand, outside the make targets, and their scripts are not kept in the tree.
The runs are listed below.

================================================  ==================  ======================================
Modules after the split                           Parameters          Result
================================================  ==================  ======================================
``wd_mhu_mshr``, ``wd_mhu_hold``, ``wd_mhu_arb``  default             equivalent to the module before the
                                                                      split: 21,180 equivalence cells
                                                                      proven, 0 unproven
``wd_mhu_mshr``, ``wd_mhu_hold``, ``wd_mhu_arb``  ``STACK_CACHE`` 0   21,179 cells proven, 0 unproven
``wd_sq``, ``wd_sq_complete``                     default             equivalent to the module before the
                                                                      split: 53,566 cells proven,
                                                                      0 unproven
``wd_sq``, ``wd_sq_complete``                     ``ENTRIES`` 4,      13,719 cells proven, 0 unproven
                                                  ``CB_DEPTH`` 1
``wd_lq``, ``wd_lq_pick``, ``wd_lq_settle``       default, cut        not finished: ``equiv_simple`` ran out
                                                                      of the 6 GB memory limit after 6,599
                                                                      of 124,470 cells, all proven
``wd_lq``, ``wd_lq_pick``, ``wd_lq_settle``       ``ENTRIES`` 8       equivalent to the module before the
                                                                      split: 32,468 cells proven,
                                                                      0 unproven
``wd_lq``, ``wd_lq_pick``, ``wd_lq_settle``       ``ENTRIES`` 8, cut  20,914 cells proven, 0 unproven
``wd_dc_shared``, ``wd_dc_fill``                  default             equivalent to the module before the
                                                                      split: 4,240 cells proven,
                                                                      0 unproven
``wd_dc_shared``, ``wd_dc_fill``                  ``WAYS`` 4          3,960 cells proven, 0 unproven
================================================  ==================  ======================================

A store-queue copy with a changed completion term, checked the same way,
left 2 cells unproven, so the check can fail. In the same way, a data-cache
copy with ``&&`` changed to ``||`` in the fill install term of
``wd_dc_fill`` left 2 of 3,960 cells unproven at ``WAYS`` 4, and a load-queue
copy with the same change in the wait-for-data term of the settled entries in
``wd_lq_settle`` left 8 of 20,914 cells unproven after ``equiv_simple`` at
``ENTRIES`` 8, cut, after which ``equiv_induct`` ran out of the memory limit.
The load-queue run of 32,468 cells was made before the lint waivers of the
new submodules were narrowed, a change to comments only. The snoop acceptance
beside fills changed ``wd_mhu_mshr`` after its runs, and it was not checked
again, because that change is meant to alter behaviour.


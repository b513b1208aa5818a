==========================
Wodonga-LSU Design Review
==========================

1. Method
=========

The plan was reviewed before design work by reviewers who had no part in it
and read only the requirements and the plan. Each finding is a concrete case
worked through the plan. A second reading of the plan against the requirements
added rows S1 to S6. The plan and the Interface Specification were fixed as
the table shows. The last column names the tests and runs that cover each row
by the names that ``make test``, ``make formal`` and the other make targets
print, and says plainly where a row is covered only in part. Tracker unit
tests belong to the tracker unit testbench, which ``make test`` runs in both
tracking builds, and top-level tests to the suite of the top-level
testbench, which ``make test`` runs on all eight builds. A test listed in
``dv/tests/known_failures.txt`` fails, and its row says so. Section 3 holds
the review of the changes made to the architecture after the plan review,
and section 4 the later review points on the snoop wait and on module size.

2. Findings
===========

The findings and their fixes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 25 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - ``sub sp,sp,a5`` leaves sp PENDING on its tag, and ``addi sp,sp,-16``
       is in T2 when that tag writes back. A learn that read the old delta
       writes KNOWN v and loses the -16. A wrong-path early load returning in
       the recovery cycle also wrote a register that recovery made UNKNOWN.
     - data corruption
     - learns are applied once, at the LVT write, against the newest state,
       bypassed into T2 and checkpoint writes, and cancelled for squashed
       producers
     - tracker unit tests ``r1_learn_race_*``, ``r1_wrong_path_result``,
       ``csrrw_trap_*`` and ``wrong_path_learn_at_recovery``, top-level test
       ``csrrw_sp_trap``, and the tracker soundness proof in task ``ci``
       (``make formal``, one uop a group, bounded at depth 7) and task
       ``pair`` (``make formal-pair``, two uops a group, bounded at depth 8)
   * - R2
     - A checkpoint is written in the cycle a learn for its PENDING base is in
       flight. Recovery restores PENDING on a producer that already wrote back,
       or after tag reuse takes a stranger's value.
     - target missed, rare corruption
     - checkpoint writes and captures see learns in flight
     - tracker unit tests ``r2_ckpt_learn_cycle_*`` and top-level test
       ``base_restore``
   * - R3
     - PTE store, ``sfence.vma``, then a store through a KNOWN base resolves
       with the stale micro-TLB entry, and a later load to the new page is
       claimed without seeing it.
     - data corruption
     - younger uops are flushed when sfence.vma completes, the hold-off covers
       store resolution, walks and refills carry a TLB generation, and the
       commit buffer drains before done
     - top-level tests ``sfence_remap``, ``sfence_forms``,
       ``kill_walk_across_sfence`` and ``spec_holdoff_bounds``
   * - R4
     - An L2 error answers the GetS of a claimed early load or the GetM of a
       committed store, which have no legal outcome, so commit or the commit
       buffer hangs.
     - hang
     - claimed loads return an access fault, and a failed commit-buffer entry
       is dropped, its address logged and the bus-error interrupt raised
     - top-level tests ``l2_error_fill``, ``nc_errors``, ``atomic_mshr``,
       ``atomic_l2_error``, ``buserr_clear_drop`` and
       ``review_squash_l2_error``
   * - R5
     - 40 stores decode while commit stalls, 8 overflow the disambiguator, and
       a mispredict leaves an overflow count that never drains.
     - target missed
     - the overflow count is derived each cycle from the store-queue
       occupancy and the disambiguator occupancy
     - top-level tests ``fed_overflow_recover``, ``fed_overflow_rule`` and
       ``spec_overflow_cycle``
   * - R6
     - Back-to-back invalidations to five M lines take about 9 cycles for the
       fifth answer.
     - target missed
     - snoop ready low while two snoops are unanswered, snoop answers ahead of
       PutM at message boundaries, and the bound excludes cycles the L2 holds
       the channel not ready
     - top-level tests ``snoop_burst``, ``snoop_stress`` and ``wb_snoops``,
       which print the worst latency from acceptance, and protocol models
       ``pipe_bound`` and ``pipe_stall`` (``make model``). Covered only in
       part, because the wait from the offer misses 8 cycles, and its judges
       ``snoop_burst_offer`` and ``snoop_stress_offer`` fail on all eight
       builds and are listed as known failures (rows W1 to W3).
   * - R7
     - A mispredict in a pointer loop makes a5 UNKNOWN, and every later
       ``addi a5,a5,8`` kept it UNKNOWN until a full flush.
     - target missed
     - a trackable uop with an UNKNOWN source makes rd PENDING on its own tag
     - tracker unit test ``r7_loop``, and the resolution rate of the programs
       in top-level test ``programs_measure``
   * - R8
     - D+3 held the micro-TLB CAM, page select, physical compares, age masking,
       claim and a port pick: about 3.7 ns.
     - timing not closable
     - port pick in D+3 from virtual facts, disambiguation and claim in D+4,
       unclaimed reads killed in D+5
     - ``make synth``, whose block timing before placement meets 2.5 ns at
       both corners on the RTL of commit d84a58c (WC setup +173.2 ps), and
       top-level test ``early_stack_d6`` for the D+6 data. The early address
       unit alone meets 2.5 ns with +300.0 ps (``syn/sta.tcl`` on its
       netlist of the run at commit 62f9629, which is not a make target),
       and ``make pnr`` lays it out at a reduced size (4 micro-TLB, 8 EIQ and
       8 disambiguator entries) that meets every layout target (WC setup
       +54.6 ps). The timing is covered only in part, because the unit has
       no layout at full size.
   * - R9
     - One-cycle recovery did a 24:1 checkpoint mux and a 64-bit add behind the
       flush input, about 2.55 ns.
     - timing not closable
     - the value-plus-delta add finishes in the cycle after recovery
     - tracker unit tests ``r9_recover_add_*`` and top-level tests
       ``recover_sp_unknown``, ``base_restore`` and ``recovery_sequences``.
       In ``make synth`` at commit 62f9629 the worst path from
       ``core_lsu_recover`` to an output meets 2.5 ns before placement with
       +544.3 ps at the WC corner, and the tracker alone meets it with
       +173.2 ps (``syn/sta.tcl``, not a make target). The later run on the
       RTL of commit d84a58c meets 2.5 ns (WC setup +173.2 ps) and does not
       report that path. The timing is covered only in part, because the
       only tracker layout of ``make pnr`` is a reduced build with two
       decode slots, three learn ports and one checkpoint, so it has no
       checkpoint multiplexer.
   * - R10
     - 2 back-end loads, 1 store and 2 early loads a cycle is 5 memory uops
       against a 4-wide decode, so a sustained average cannot be met.
     - target not measurable
     - judged port by port over a 2,000-cycle window in which every port is
       offered whenever decode width and queue occupancy allow, and every
       offer must be accepted
     - top-level tests ``throughput`` and ``sustained_throughput``
   * - R11
     - An LR, then the core's own stack accesses migrate the reserved line,
       clearing the reservation, so the SC of an LR/SC loop fails forever.
     - hang
     - the reservation is kept by physical address across own migrations
     - top-level tests ``lrsc_migration`` and ``spec_lr_alias``
   * - R12
     - A save and its restore a few uops apart: the restore overlaps a store
       in flight and is never claimed.
     - claim rate
     - none, because no early load may pass an overlapping older store.
       Resolution and claims are counted separately.
     - top-level test ``programs_measure`` prints resolution and claims by
       cause
   * - S1
     - A load of s0 (tag 20) then ``addi sp,s0,-64`` leaves sp PENDING(20,-64).
       A learn checked against its own rd only teaches s0, so sp stays
       PENDING until tag 20 is reused and then becomes KNOWN with a wrong
       value.
     - data corruption
     - every learn is matched against the pending tag of every register, in
       the LVT, the bypasses and the checkpoint captures
     - tracker unit test ``copied_pending``
   * - S2
     - A committed store waits in the commit buffer while an
       ``amoswap.w.rl`` that is oldest releases a lock, or an amoadd to the
       same address reads memory before the buffered store.
     - data corruption
     - AMO, LR and SC start only when every older store has left the store
       queue and the commit buffer
     - top-level tests ``amo_release_order`` for the first form (an
       ``amoswap.w.rl`` freeing a lock while an older store to another line,
       or to the next doubleword of the lock line, waits for a late GetM,
       checked at the L2 port by a spinning second agent) and
       ``amo_after_store`` for the second.
   * - S3
     - An interrupt flushes an AMO or a device load after it has changed
       memory, so it runs twice.
     - data corruption
     - ordered-start handshake: after the grant the core takes no interrupt
       or flush, and the LSU requests no replay, until the uop commits
     - top-level tests ``amo_start_grant`` and ``killmeet_start_flush``
   * - S4
     - A PTE store waits in the commit buffer while sfence.vma completes, and
       the walker, which cannot see the buffer, reads the old PTE.
     - data corruption
     - sfence.vma waits until every older store has left the store queue and
       the commit buffer
     - top-level test ``sfence_remap``
   * - S5
     - A GetS for a line overtakes the same line's eviction notice, and the
       late notice removes this L1 from the directory while it holds the line.
     - data corruption
     - a request for a line with an eviction outstanding waits for the
       eviction acknowledgement
     - protocol message models ``msg_one_line`` and ``msg_two_lines``
       (``make model``) and top-level test ``evict_then_miss``
   * - S6
     - Two sections disagreed on whether migration clears the LR reservation,
       and one reading livelocks an LR/SC loop with a stack access between.
     - hang
     - migration does not clear the reservation, but snoop invalidations and
       evictions to the L2 do
     - top-level test ``lrsc_migration``

3. Later architecture changes
=============================

Rows C1 to C5 cover five changes made after the plan review, which were
reviewed in the same way, independently of their design. The review read the requirements, the
Interface Specification, the Microarchitecture document, the Coherence
Protocol document and the Verification document, and not the RTL. Row C5 is a
proposed change, so its reasoning was reviewed rather than its text. Each
change was worked through a recovery in the cycle of the event, a branch that
commits in its own recovery cycle, recoveries one cycle apart, a flush one or
two cycles after a recovery, a recovery and a flush in one cycle, full
queues, an entry allocated again in the cycle after its kill, and a snoop or
an L2 error meeting the event. A reset in mid-operation adds no case, because
the state these changes add (the registered miss, the ninth slot and the E4
registers) is control state that reset clears. Rows C2, C3 and C5 give a
failing case that followed from the documents as they were written. In each
the RTL already behaved as the fix states, so the fix is to the documents.

Rows C6 to C12 cover seven later changes, reviewed in the same way from the
same documents: the snoop holds of atomics, of LR reservations and of
loads, the rule that no held line is a victim, the eviction bound
behind snoop answers, the round-robin fill and acknowledgement order, and the
store-pipe hold while an atomic completion waits (Interface Specification,
sections 3.3, 7 and 7.1). Besides the cases above, each was worked through two
snoops in a row, a hold ending in the cycle a snoop is offered, and an
eviction waiting while holds and fills compete. Reset adds no case here
either, because the L2 and the core drop every transaction open with the block
when it is reset (Interface Specification, section 2.1). Rows C6, C7 and C11
give cases that fail on the documents. The fixes of these rows are proposed
and not yet made. For row C7 the directed test ``review_second_lr`` was
written, and it now counts condition 1 from the first LR.

The changes, the cases worked and the outcome are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 25 20

   * - Id
     - Change and failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - Picks and searches run without the kill of their own cycle, which
       drops valids at flop inputs and port valids only (Microarchitecture,
       section 3.2). Worked for the load-queue reissue pick, the store pipe,
       store completion, EIQ reads, the stack-cache port announcement and
       the claim, in every case listed above. Decode ready is low in the
       kill cycle, so an entry allocated again becomes live two cycles after
       its kill, one cycle after the work picked from it is dropped. The
       queues find killed entries from the restored tails and the EIQ from
       the tag registered in the cycle before, so a branch that commits in
       its own recovery cycle kills the right entries. No case failed. A
       pick given to a killed entry costs that resource one cycle, and only
       under a recovery or flush, which the sustained rate excludes.
     - none
     - none needed
     - top-level tests ``recovery_positions``, ``recovery_full_queues``,
       ``recovery_sequences``, ``recovery_branch_commits`` and
       ``kill_lq_dropped_miss``
   * - C2
     - The DTLB registers a miss and starts its walk in the next cycle, and
       a miss looked up in the cycle a walk ends starts no walk
       (Microarchitecture, sections 3.6 and 4.5). Section 3.6 says that
       ``dtlb_all_wake`` pulses when a walk ends, two cycles after the walk
       response. A walk answers in cycle P and wakes in P+2. A load in E2 in
       P+2 misses on another page and starts no walk. Its miss is seen in
       E3 (P+3) and it waits from E4 (P+4). The only wake window given for
       the load queue (section 4.2) covers a load's E4 and the cycle before,
       so the wake of P+2 is lost.
       No walk is in flight or registered, and the load waits until another
       miss walks. If it is the oldest load, the block hangs. Killed misses
       that start a walk a cycle later were worked against an sfence.vma
       flush in the same cycle, a walk port held not ready and recoveries
       one cycle apart, and none failed.
     - hang, as documented
     - Fixed in the Microarchitecture document, section 3.6: a walk ends in
       the cycle of its response, and a load takes a wake seen in its E2, E3
       or E4, a store one seen in its E2 or E3. The RTL already counted the
       wake of a load's E2.
     - ``kill_walk_across_sfence`` and ``recovery_positions`` for killed-miss
       walks. ``review_walk_end_load`` and ``review_walk_end_store`` for a
       lookup in the cycle the walk ends, with the E2
       of the oldest load or store placed from two cycles before to two
       cycles after the walk response and a lost wake caught by the cycle
       watchdog.
   * - C3
     - The far ordering search leaves out this cycle's E4 loads, and each
       pipe registers its E4 load for the ninth slot when it is marked,
       performs and lies beyond the first eight places (Microarchitecture,
       section 4.2). A line-crossing load 8 or more places from the head
       has its first part performed and marked by an invalidation. Its
       second part misses in E4 in cycle c. It keeps its performed bit and
       mark, but the far search skips it and its pipe does not register it,
       so in c+1 the port shows a younger marked load or none, where
       section 3.5 of the Interface Specification asks for the oldest. The
       load has no result, so it cannot commit in c+2, and it is shown again
       from c+2. Wrong data is never committed, but the core may flush from
       the younger load first. Also worked, without a failure: an E3 hit
       that performs in E4, a claimed load whose E4 read returns no data, a
       kill in c or c+1, a flush with commits in c, four commits in c and
       four in c+1, and an entry allocated again in c+1.
     - none (one extra replay, and a cycle-by-cycle check of the port
       fails)
     - Fixed in the Microarchitecture document, section 4.2: a pipe
       registers its E4 load when it is marked, and a load performed before
       E4 counts as marked there. The RTL already did so.
     - ``lq_order_four``, ``lq_order_eight``, ``snoop_replay`` and
       ``store_load_replay`` for the other cases. ``review_ninth_cross`` for
       the line-crossing case, with ten older loads ahead of the crossing
       load, the invalidation placed 1 to 10 cycles after its issue and the
       replay port checked in every cycle.
   * - C4
     - A load squashed in a cycle still makes that cycle's cache, DTLB and
       forwarding requests (Microarchitecture, section 4.2). Worked for a
       load squashed in E2 with a DTLB miss, in E3 with a miss (first waiter
       reported settled in E4), in E4 with its miss in the kill cycle (the
       entry is free, so settled, in the next cycle and is not live again
       before the cycle after), an early load squashed in D+5 with its
       stack-cache miss, a miss that moves a line to the other side, an L2
       error and a snoop on the squashed load's MSHR, and a forwarding
       answer with ``wait_data``. A non-cacheable load cannot be squashed
       once granted. No case failed. The E4 and D+5 cases rely on the MHU
       taking a first waiter's settled report in the cycle after its miss,
       and the document gives the one-cycle report for the E3 case only.
     - none
     - none needed. Extra walks and line moves cost performance only.
     - ``kill_lq_dropped_miss`` (recoveries 0 to 4 cycles after issue),
       ``recovery_positions``, ``review_squash_l2_error``,
       ``review_squash_snoop``, ``review_squash_wait_data`` and
       ``review_squash_pregrant``. The snoop test invalidates the line while
       the squashed load's GetS waits at the port. ``review_squash_pregrant``
       has the L2 invalidate the line after taking the GetS and before
       granting it, with an L2 error or data in the grant, and places the
       squash from the invalidation's offer to 3 cycles after the grant's
       first beat.
   * - C5
     - Proposed: the start request is gated by the full flush alone, and the
       ordering unit takes store resolutions and claims without the kill of
       their cycle. Failing case: branch B is the oldest uncommitted uop at
       the start of cycle R and commits in R, its own recovery cycle. The
       AMO after it has every older store written. ``core_lsu_commit`` of R
       names the AMO as oldest after the commits, and the recovery squashes
       it in R. A request raised from that report is up in R for a squashed
       uop, and a request flop set from it is up in R+1 for the same uop.
       Section 3.6 of the Interface Specification has no rule that the core
       ignores it, and a core that grants it takes no flush and no interrupt
       until the AMO commits, which never happens. The argument holds when
       the request in a cycle is raised only for a uop still held at the
       start of that cycle and named oldest by the commit report of the
       cycle before, because a recovering branch is uncommitted at the start
       of its cycle and so younger than that uop. Resolutions and claims were
       worked for a squashed store and a surviving store resolved in R, a
       claim in R of a load killed in R, and the entry allocated again in
       R+1. They hold if a squash or an allocation clears the performed bit
       and the mark ahead of a set in the same cycle. Section 4.2 of the
       Microarchitecture document ends the mark at a squash, but names no
       event that clears the performed bit of a freed entry. A stale bit
       would replay the entry's next load once.
     - hang (request raised from the commit report of its own cycle),
       none otherwise
     - Fixed in the documents. Section 3.6 of the Interface Specification
       states that the request rises no earlier than the cycle after the
       commit report that names its uop the oldest, and not when the uop is
       squashed in that cycle, as the RTL already raised it. Section 4.2 of
       the Microarchitecture document states that allocation clears the
       performed bit and the mark.
     - ``killmeet_start_recover`` (AMO, LR, SC and non-cacheable uops on the
       wrong path of a branch that commits in its own recovery cycle, whose
       start request must never appear), ``killmeet_start_flush``,
       ``amo_start_grant`` and ``recovery_sequences``
   * - C6
     - A line installed in M or E for an atomic's miss is held against
       snoops until the atomic completes, and an LR's line from the third
       cycle after its start grant until the data cache answers it, in one
       shared register (Interface Specification, section 7.1). No recovery
       or flush meets the atomic after its grant (section 3.6). No snoop of
       the line can be offered in the install cycle, because the L2 snoops
       the line only after it takes the grant acknowledgement, which is due
       from the cycle after the install, when the hold starts. An L2 error
       installs nothing and starts no install hold, and it ends an LR lookup
       hold, because the data cache answers the LR with the fault. Atomics
       run one at a time, so no other hold of the shared register starts
       while an install hold's atomic is in flight. The documents do not say
       whether an install for an MSHR that an atomic joined starts the
       install hold. Either reading is bounded, because an atomic that a
       snoop restarts then misses on an MSHR of its own. Failing
       case on the documents: an LR that faults on its address, placed
       between a constrained LR and SC. Section 3.6 starts every LR after a
       handshake, and the lookup hold counts from any LR's start grant, so the
       shared register would move to the faulting LR's line and end the
       reservation hold, and a waiting snoop would then fail the SC. At the
       ports no faulting atomic asks for a start (``spec_fault_reservation``
       with ``+verbose`` on 111: 36 start requests in 18 rounds, each for
       the LR or the SC).
     - target missed on the documents, none seen at the ports
     - Proposed for section 3.6 of the Interface Specification: an AMO, LR
       or SC that faults on its address or its translation completes with
       its exception and raises no start request.
     - ``amo_spin_progress`` (every atomic completes on the first grant of
       its line within 31 cycles of the acknowledgement, no snoop of the line
       accepted in between), ``evict_during_hold``, ``atomic_on_fill``,
       ``atomic_join_wake``, ``atomic_l2_error``,
       ``load_error_before_atomic``, and the hold rules of the miss-handling
       checker in every test. Covered only in part, because
       ``spec_fault_reservation`` offers no snoop.
   * - C7
     - The reservation hold takes over the LR lookup hold for LRSC_HOLD
       cycles and restarts once with ATOMIC_HOLD cycles at the SC's start,
       and a second LR of the reserved line neither restarts nor extends it
       (Interface Specification, section 7.1). Failing case: LR, a second LR
       of the same word, then the SC, with no snoop offered when either LR
       reaches the data cache. The second LR and the SC form a constrained
       pair. An SC granted within 63 cycles of the second LR's perform, but
       more than 63 after the first LR's, finds the hold ended, and an
       invalidation offered after the second LR is accepted ahead of the SC.
       The SC fails, where condition 1 promises success. Also worked: the
       hand-overs from the install and lookup holds, an LR of another line
       or an AMO ending the hold, an L2 error that clears the reservation,
       and a second agent's snoop offered when the hold ends (condition 3).
       An SC granted exactly 63 cycles after the LR performs restarts the
       count in the first cycle after the count, and the documents do not
       say that the restart wins there.
     - target missed (one failed try of the pair, then a fresh hold)
     - Proposed for section 7.1 of the Interface Specification: when the
       LR of a pair finds its line held by an earlier LR's reservation hold,
       condition 1 counts from that earlier LR, and a restart in the cycle
       the count ends keeps the hold. A restart at every LR would let an LR
       loop keep a snoop waiting without bound.
     - ``review_second_lr``, which counts condition 1 from the first LR
       and checks that the second LR does not extend the hold. In 4 of its
       8 rounds the SC is granted 32 to 50 cycles after the second LR
       completes and 65 to 81 after the first, the invalidation is accepted
       64 cycles after the first LR completes, and the SC fails, as
       allowed. The SCs granted earlier succeed. It passes on builds 111
       and 000 and was not run on the other six since the change.
       ``lr_run_hold`` runs LR after LR of one line with no SC.
       ``lrsc_progress``, ``snoop_behind_hold``, ``spec_fault_reservation``,
       ``evict_reserved_line`` and the judge of ``random_system`` cover the
       other cases. No test places the SC's grant at the end of condition 1.
   * - C8
     - A line installed in either cache for an MSHR whose first waiter is a
       load is held against snoops until the load completes or is gone, for
       LOAD_HOLD cycles at most, and while any line is held for a load, snoop
       ready is low in the first cycle of every offer (Interface
       Specification, section 7.1). A load squashed in the install cycle or
       during the hold reports its entry settled, and the hold ends in the
       next cycle. An entry allocated again in the cycle after its kill is
       free, so settled, in that cycle and live only from the next (row C4),
       and a missed report would cost at most LOAD_HOLD cycles. An L2 error
       installs nothing and starts no hold. A migration install can meet a
       snoop already offered. That snoop is refused while the fill is in
       flight and from the next cycle by the registered compare against the
       set flags (Microarchitecture, section 3.10). Two snoops in a row each
       lose the first cycle of their offer. A hold that ends while a snoop
       of its line is offered blocks holds of that line until the snoop is
       accepted, so a snoop waits at most 17 cycles in a row for load holds.
       A load that merged into another access's MSHR has no hold of its own
       and can miss once more. No case failed.
     - none
     - none needed
     - ``load_progress`` (48 rounds with a snoop behind every grant, each
       load within 1,024 cycles of decode, each snoop accepted within 144
       cycles of its offer, and the load holds checked cycle by cycle by the
       miss-handling checker), ``evict_load_held_line``,
       ``kill_lq_dropped_miss``, ``snoop_stress`` and ``random_system``.
       The merged load is covered only by reasoning.
   * - C9
     - A line held by the shared register or by a load install hold is never
       the victim of a fill, and a fill whose set has every way valid and
       held keeps its port and chooses again (Interface Specification,
       section 7). While it waits no new load hold can start in that cache
       and the shared register holds one way, so the wait ends within
       LOAD_HOLD cycles of the last install on that port, plus the cycles
       the cache spends on coherence lookups and commit-buffer writes. The
       fill takes its
       turns on the shared tag port, so an atomic or LR that ends a hold is
       not stopped by it. Snoop ready stays low while the fill is offered,
       so snoops also wait for the held ways. A way pinned by an upgrade is
       skipped as before, and a held way is skipped even when every other
       way is pinned. A victim chosen in the cycle before an LR lookup hold
       starts on its line is evicted, and the LR then misses and fetches the
       line again, which the hold allows. No case failed.
     - none (snoops wait longer, section 4)
     - none needed
     - ``evict_reserved_line``, ``evict_load_held_line`` and
       ``evict_during_hold``, with ``a_held_not_dc_victim``,
       ``a_load_held_not_dc_victim`` and ``a_load_held_not_sc_victim`` in
       every test. Covered only in part: no test reaches a set with every
       way held, and ``evict_reserved_line`` failed a data check at seed 2
       on 000, where its SC started outside condition 1 (not in the suite).
   * - C10
     - Once two snoop answers have gone ahead of a waiting PutM or eviction
       notice, snoop ready is low until an eviction starts, so an eviction
       starts within 80 ready cycles of the snoop-response channel
       (Interface Specification, section 7). Worked with snoops offered back
       to back on a slow channel and PutMs waiting: the snoops already
       accepted keep their 8-cycle bound, at most four answers of two beats
       go between two eviction starts, and eight entries in rotation give
       the 80 cycles. A snoop that finds its line's PutM unsent turns it into
       a clean notice, which still starts within the bound. A held snoop
       sends no answer, so it only helps the eviction. A fill held back for
       a writeback entry waits for this bound and the L2's eviction
       acknowledgement, and a fill waiting for held ways has already
       reserved its entry. No case failed.
     - none
     - none needed
     - ``evict_under_snoops`` (the eviction wait counted at the port and by
       ``a_evict_srsp_bound``, which failed there on a copy of the RTL
       without the rule), ``wb_snoops`` and ``snoop_burst``
   * - C11
     - Fills take each cache's fill port, and grant acknowledgements the
       acknowledgement channel, in rotation over the MSHRs, within 16 free
       or ready cycles (Interface Specification, section 7). Failing case on
       the documents: rule 4 of the Coherence Protocol document (section
       1.2) sends the acknowledgement in the cycle of the install, and so
       does its pipeline model (section 2.1), while section 7 makes it due
       from the cycle after and lets it wait behind up to 15 others. A test
       written from rule 4 fails on every install. The later
       acknowledgement is safe, because the L2 snoops the line only after
       taking it, when the line is in its cache and its holds have started.
       Also worked: 16 fills waiting while snoops are accepted
       between them (a snoop's lookup is outstanding for three cycles, and
       free cycles recur while its slot waits for the answer), fills held
       back for writeback entries, a migration cancelled by an
       invalidation, fills of squashed loads, and grants with an L2 error,
       which take no fill and no acknowledgement.
     - none (documents)
     - Proposed for rule 4 of the Coherence Protocol document, and the same
       sentence of section 2.3 of the Verification document: the
       acknowledgement is offered from the cycle after the install, in the
       order of section 7 of the Interface Specification, never before the
       install. The models do not cover the later acknowledgement.
     - ``a_fill_bound`` and ``a_ack_bound`` of the miss-handling checker in
       every test, ``snoop_stress+12@000`` (the hang of the earlier
       lowest-index pick, passing since), and ``snoop_stress`` and
       ``random_stream`` at seeds 1 to 125 on 111 after the change
   * - C12
     - The store port's ready is low while the completion of an AMO, LR, SC
       or non-cacheable store waits for ``lsu_core_st_done``, and the stores
       already issued leave that port within five cycles (Interface
       Specification, section 3.3). No recovery or flush meets the waiting
       uop after its grant, and a recovery that squashes younger stores in
       the pipe only removes their completions. With the store queue full of
       younger stores, decode stalls and issue stops until the completion
       leaves. An entry allocated again after its kill waits at the store
       port like any younger store. An atomic whose fill fails
       completes with its fault through the same wait. No case failed. The
       documents give no budget from an atomic's install to its completion,
       so the ATOMIC_HOLD bound of section 7.1 rests on the checker and not
       on a stated sum.
     - none
     - none needed
     - ``random_squash+126@000`` (the seed whose atomic completion waited
       past its hold, passing since), ``a_atom_done_leaves`` and
       ``a_atomic_done_in_hold`` in every test, ``amo_spin_progress``,
       ``atomic_mshr`` and ``random_system``

4. Snoop wait and module size
=============================

Later review points on the snoop wait seen by the L2 and on the split of two
large modules are listed below, each with the runs that the Verification
document and the README record. The state is that of the RTL on which those
runs were made.

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 25 20

   * - Id
     - Point
     - Severity
     - Outcome
     - Test or run
   * - W1
     - The requirements ask for every snoop to be answered within 8 cycles,
       and the Interface Specification (section 7) counts that bound from
       acceptance. The L2 model also measures each snoop from its offer,
       leaving out cycles with no snoop offered, cycles with two snoops
       open and cycles with the snoop-response channel not ready, and
       classes a snoop as held when a hold of its line is possible at the
       ports, or when it waits behind such a snoop (Verification, section
       2.5).
     - target missed
     - The wait from the offer is printed, not judged, in six tests. On the
       default seeds of commit ea047a9, the worst other snoop took 18 to 31
       cycles in ``snoop_burst`` and 11 to 45 in ``snoop_stress`` over the
       eight builds, and 287 to 458 other snoops a run took more than 8.
       Every one was answered within 6 cycles of its acceptance.
     - ``MEASURE`` lines ``<test>_offer_latency_max_other``,
       ``_max_held``, ``_snoops_other`` and ``_snoops_held`` of
       ``snoop_burst``, ``snoop_stress``, ``random_stream``,
       ``random_system``, ``load_progress`` and ``lrsc_progress``
       (``make test``)
   * - W2
     - The judge of the wait from the offer. A snoop of a line that is not
       held waits while a fill is offered or in flight, because snoop ready
       is low then (Interface Specification, section 7), so grants that
       arrive back to back keep an offered snoop out. In ``snoop_stress``
       94 % to 100 % of the late snoops were refused only while a grant was
       not yet acknowledged.
     - target missed
     - Open. A trial rule under which no fill starts while a snoop is
       offered cut the worst wait to 9 to 11 cycles on 111, but
       ``kill_sc_fill_snoops@110`` then reached 12 of its 16 stack-cache
       victims, so it was not taken (README).
     - ``snoop_burst_offer`` and ``snoop_stress_offer``, which repeat the
       stimulus of ``snoop_burst`` and ``snoop_stress``, fail on all eight
       builds and are listed as known failures
   * - W3
     - A snoop of a held line, and every snoop behind it on the channel, can
       wait up to 145 cycles before it is accepted: 128 for the shared
       register's holds and LOAD_HOLD + 1 for load install holds (Interface
       Specification, section 7.1).
     - target missed
     - Kept as a known issue, because the constrained LR/SC guarantee and
       load progress need the holds. The worst held snoop measured was 61
       cycles from its offer (``random_system`` on 000).
     - ``lrsc_progress`` and ``load_progress`` accept every snoop of their
       lines within 144 cycles of its offer, the miss-handling checker
       bounds each hold in every test, and ``snoop_behind_hold`` (row W4)
   * - W4
     - A snoop of another line offered right behind a snoop that a
       reservation hold refuses must be answered within the hold's bound
       plus the answer bound, 136 cycles from its offer.
     - none
     - Met on every build. In four rounds the SC is held back 15 to 45
       cycles after the LR's completion, the reserved line's snoop must not
       be accepted before the SC's start grant, and both snoops must be
       classed held. The snoops behind took 46 to 53 counted cycles and the
       held ones 45 to 52.
     - ``snoop_behind_hold``, which passed on all eight builds
   * - W5
     - The MSHR table was split: its snoop holds moved into ``wd_mhu_hold``
       and its MSHR picks into ``wd_mhu_arb`` (Microarchitecture, sections
       3.10 and 5).
     - none
     - Yosys proves the split equivalent to the module before it at the
       default size and without the stack cache (Verification, section
       8.3). Mutant row M28 follows its line inside ``wd_mhu_mshr``, and no
       row of the table lies in the two new modules.
     - The clean-clone run of ``.ci/run`` at commit d84a58c, which holds
       the split: 964 tests passed and the 16 known failures of row W2
       failed, and formal, coverage and mutants (30 of 30 live rows killed)
       passed. The elaboration of 111 was stopped for memory and passed
       alone. ``make synth`` on the same RTL meets 2.5 ns (WC setup
       +173.2 ps), and the reduced miss-handling layout on the split RTL
       meets every layout target (``make pnr``).
   * - W6
     - The store queue was split: its completion stages, completion kill,
       fence completion, resolution and data wake moved into
       ``wd_sq_complete`` (Microarchitecture, section 1).
     - none
     - Yosys proves the split equivalent to the module before it at the
       default and the reduced size (Verification, section 8.3). Mutant rows
       M16 to M18 stay in ``wd_sq``, and no row lies
       in ``wd_sq_complete``. The store-queue layout predates the split.
     - The clean-clone run of ``.ci/run`` and ``make synth`` at commit
       d84a58c, as for row W5
   * - W7
     - ``random_system`` mixes AMOs, LR and SC, device accesses, faults, L2
       errors, satp writes and sfence.vma into the random programs, with
       upgrade races and snoops before a grant, and judges every LR and SC
       from the ports (Verification, section 2.1).
     - none
     - In ``make test`` on all eight builds at 1,200 calls, where the
       default seed passed and drew all 47 kinds on each build in 43 to
       71 s. Faults planted by hand in copies of the RTL (PB1 to PB4 of the
       Verification document, section 2.3) showed that the judge fails an SC
       that succeeds after an invalidation cleared its reservation (PB3) and
       that the reference model fails a wrong AMO result (PB4). PB1 and PB2,
       each one of two invalidation terms of the reservation clear, were not
       caught. Covered only in part: no run evicted a line, so the judge's
       eviction rule is not reached, and the test fits ``TEST_TIMEOUT``
       only at the suite's ``-O1`` build.
     - ``random_system`` (``make test``), and PB1 to PB4 with
       ``dv/tb/run.sh`` on build 111
   * - W8
     - Seeds of ``random_system`` in ``make regress``, which runs seeds 1 to
       200 on 111 and 000 and 1 to 50 on the other builds, about 39,000 of
       its 88,000 CPU seconds.
     - none
     - Seeds 1 to 10 passed on 111 and 000 at 1,200 calls, run with
       ``dv/tb/run.sh`` outside ``make regress``, and seeds 1 to 30 passed
       there at the earlier length of 100 calls. Covered only in part:
       ``make regress`` has not run ``random_system``, and the other six
       builds have run only the default seed at the present length.
     - ``random_system+1`` to ``+10`` on 111 and 000 (``dv/tb/run.sh``)

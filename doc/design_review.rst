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
testbench. Section 3 holds the review of the changes made to the
architecture after the plan review.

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
       which print the worst latency, and protocol models ``pipe_bound`` and
       ``pipe_stall`` (``make model``)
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
       both corners (WC setup +114.9 ps, joined with ``SYNTH_KEEP=1``), and
       top-level test ``early_stack_d6`` for the D+6 data. The early address
       unit alone meets 2.5 ns in ``syn/run.sh unit wd_eau``, which is not a
       make target. The timing is covered only in part, because the early
       address unit has no layout and the block netlist predates the
       held-victim rule and the store-pipe hold of an atomic completion.
   * - R9
     - One-cycle recovery did a 24:1 checkpoint mux and a 64-bit add behind the
       flush input, about 2.55 ns.
     - timing not closable
     - the value-plus-delta add finishes in the cycle after recovery
     - tracker unit tests ``r9_recover_add_*`` and top-level tests
       ``recover_sp_unknown``, ``base_restore`` and ``recovery_sequences``.
       In ``make synth`` of the block the worst path from
       ``core_lsu_recover`` to an output meets 2.5 ns before placement with
       +544.3 ps at the WC corner, and the tracker alone meets it in
       ``syn/run.sh unit wd_rvt``, which is not a make target. The timing is
       covered only in part, because the only tracker layout of ``make pnr``
       is a reduced build with two decode slots.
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
       ``amoswap.w.rl`` freeing a lock while an older store to another line
       waits for a late GetM, checked at the L2 port by a spinning second
       agent) and ``amo_after_store`` for the second.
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

Five changes made after the plan review were reviewed in the same way,
independently of their design. The review read the requirements, the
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

The snoop holds of atomics, LR reservations and loads, the rule that no held
line is a victim, the eviction bound behind snoop answers, the round-robin
fill and acknowledgement order and the store-pipe hold while an atomic
completion waits (Interface Specification, sections 3.3, 7 and 7.1) were
added after this review. They have not been reviewed in this way, and no row
below covers them.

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
       ``review_squash_snoop`` and ``review_squash_wait_data``. The snoop
       test invalidates the line while the squashed load's GetS waits at the
       port. The L2 model can also snoop a line between accepting its GetS
       and granting it (``pregrant_pct``), but only ``random_system`` does
       so, and it is not aimed at squashed loads, so no test of the suite
       is known to cover that window.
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

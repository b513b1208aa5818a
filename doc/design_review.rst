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
print, and says plainly where a row has no covering run.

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
       ``csrrw_trap_*`` and ``wrong_path_learn_at_recovery``; top-level test
       ``csrrw_sp_trap``; tracker soundness proof, task ``ci``
       (``make formal``, one uop a group) and task ``pair``
       (``make formal-pair``, two uops a group)
   * - R2
     - A checkpoint is written in the cycle a learn for its PENDING base is in
       flight. Recovery restores PENDING on a producer that already wrote back,
       or after tag reuse takes a stranger's value.
     - target missed, rare corruption
     - checkpoint writes and captures see learns in flight
     - tracker unit tests ``r2_ckpt_learn_cycle_*``; top-level test
       ``base_restore``
   * - R3
     - PTE store, ``sfence.vma``, then a store through a KNOWN base resolves
       with the stale micro-TLB entry, and a later load to the new page is
       claimed without seeing it.
     - data corruption
     - younger uops are flushed when sfence.vma completes, the hold-off covers
       store resolution, walks and refills carry a TLB generation, and the
       commit buffer drains before done
     - top-level tests ``sfence_remap``, ``sfence_forms`` and
       ``kill_walk_across_sfence``
   * - R4
     - An L2 error answers the GetS of a claimed early load or the GetM of a
       committed store, which have no legal outcome, so commit or the commit
       buffer hangs.
     - hang
     - claimed loads return an access fault; a failed commit-buffer entry is
       dropped, its address logged and the bus-error interrupt raised
     - top-level tests ``l2_error_fill``, ``nc_errors`` and ``atomic_mshr``
   * - R5
     - 40 stores decode while commit stalls, 8 overflow the disambiguator, and
       a mispredict leaves an overflow count that never drains.
     - target missed
     - the overflow count is derived each cycle from the store-queue
       occupancy and the disambiguator occupancy
     - top-level test ``fed_overflow_recover``
   * - R6
     - Back-to-back invalidations to five M lines take about 9 cycles for the
       fifth answer.
     - target missed
     - snoop ready low while two snoops are unanswered, snoop answers ahead of
       PutM at message boundaries, and the bound excludes cycles the L2 holds
       the channel not ready
     - top-level tests ``snoop_burst``, ``snoop_stress`` and ``wb_snoops``,
       worst latency printed; protocol models ``pipe_bound`` and
       ``pipe_stall`` (``make model``)
   * - R7
     - A mispredict in a pointer loop makes a5 UNKNOWN, and every later
       ``addi a5,a5,8`` kept it UNKNOWN until a full flush.
     - target missed
     - a trackable uop with an UNKNOWN source makes rd PENDING on its own tag
     - tracker unit test ``r7_loop``
   * - R8
     - D+3 held the micro-TLB CAM, page select, physical compares, age masking,
       claim and a port pick: about 3.7 ns.
     - timing not closable
     - port pick in D+3 from virtual facts, disambiguation and claim in D+4,
       unclaimed reads killed in D+5
     - unit synthesis of ``wd_eau`` alone (``syn/run.sh unit wd_eau``), timed
       at the slow corner before placement, and ``make synth`` of the block,
       whose early address unit paths meet 2.5 ns (the block still fails on
       the recovery input).
   * - R9
     - One-cycle recovery did a 24:1 checkpoint mux and a 64-bit add behind the
       flush input, about 2.55 ns.
     - timing not closable
     - the value-plus-delta add finishes in the cycle after recovery
     - tracker unit tests ``r9_recover_add_*``; unit synthesis of ``wd_rvt``
       alone (``syn/run.sh unit wd_rvt``). In ``make synth`` of the block the
       recovery input still fails 2.5 ns through the checkpoint row into the
       other units' kill logic, so the path is not closed at block level.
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
     - top-level test ``lrsc_migration``
   * - R12
     - A save and its restore a few uops apart: the restore overlaps a store
       in flight and is never claimed.
     - claim rate
     - none, because no early load may pass an overlapping older store;
       resolution and claims are counted separately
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
     - top-level test ``amo_after_store``
   * - S3
     - An interrupt flushes an AMO or a device load after it has changed
       memory, so it runs twice.
     - data corruption
     - ordered-start handshake: after the grant the core takes no interrupt
       or flush, and the LSU requests no replay, until the uop commits
     - top-level test ``amo_start_grant``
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
       (``make model``); top-level test ``evict_then_miss``
   * - S6
     - Two sections disagreed on whether migration clears the LR reservation,
       and one reading livelocks an LR/SC loop with a stack access between.
     - hang
     - migration does not clear the reservation; snoop invalidations and
       evictions to the L2 do
     - top-level test ``lrsc_migration``

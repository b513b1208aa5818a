=====================================
Wodonga-LSU Microarchitecture
=====================================

1. Units
========

The block is split into the units below. Each unit is one directory under
``rtl/`` and its top module carries the unit's name. The checkpoint array is
instantiated inside the tracker, the disambiguator inside the early address
unit and the commit buffer inside the store queue, because each pair shares a
pipeline. Every other unit is instantiated by ``wd_lsu``.

The following table lists the units.

=================  ==========  =================================================
Unit               Module      Contents
=================  ==========  =================================================
Tracker            wd_rvt      LVT, T1 and T2, learning, elimination, kill
Checkpoints        wd_ckpt     24 checkpoints, capture of pending producers
Early address      wd_eau      micro-TLB, port pick, claim, EIQ, hold-off
Disambiguator      wd_fed      32 decoded stores, overlap check
Load queue         wd_lq       64 entries, back-end load pipes, results, replay
Store queue        wd_sq       48 entries, store pipe, forwarding, atomics order
Commit buffer      wd_cb       8 merging line entries, drain
Stack cache        wd_sc       8 KB, 4 ways, 2 reads and 1 write a cycle
Data cache         wd_dc       32 KB, 8 ways, 4 banks, atomics, reservation
DTLB               wd_dtlb     48 entries, page walks, sfence.vma
Miss handling      wd_mhu      16 MSHRs, migration, snoops, L2 port
Registers          wd_regs     control bits, counters, bus-error log
=================  ==========  =================================================

Inside the store queue, ``wd_sq`` holds the entries, allocation, pointers and
the move to the commit buffer. The store pipe (``wd_sq_pipe``), the forwarding
search of each load pipe (``wd_sq_fwd``), the oldest-uop sequencer
(``wd_sq_atomic``) and the completion block (``wd_sq_complete``) are its
submodules. The completion block holds the completion stages, the completion
kill bits found a cycle ahead and the fence completion, and it drives
``sq_core_st_done``, ``sq_rvt_learn``, ``sq_all_resolve`` and ``sq_lq_data``.

The store queue has two build parameters, ``ENTRIES`` (default 48) for its
entries and ``CB_DEPTH`` (default 8) for the commit-buffer entries. They allow
the unit to be synthesized and laid out alone at reduced size, for example
with 8 and 2 entries. Index and pointer widths stay those of the full size, so
the ports do not change, and the block always uses the defaults. ``ENTRIES``
must lie between the decode width and 64, and ``CB_DEPTH`` between 1 and 8.

The early address unit has three such parameters, ``UTLB_DEPTH`` (default 8)
for the micro-TLB, ``EIQ_DEPTH`` (default 16) for the early-issue queue and
``FED_DEPTH`` (default 32) for the disambiguator. The micro-TLB takes a power
of two from 2 to 8 and the queue 2 to 16. The disambiguator takes a power of
two from the decode width to 32, because its pointers keep the width of the
full size and wrap at 64, so the low bits of a pointer are its entry at every
size.

The miss-handling unit takes ``MSHR_DEPTH`` (default 16, from 1) and
``WB_DEPTH`` (default 8, from 2, one entry for each fill's victim) in the
same way. Entries past the count are never allocated, so MSHR and writeback
indices and the L2 ids keep their full-size encoding. The two snoop slots
are fixed.

2. Cycle names
==============

D is the cycle in which a group is accepted on the decode port
(``core_lsu_dec_valid_d`` and ``lsu_core_dec_ready_d`` both high). T1 is D+1
and T2 is D+2. A back-end load accepted on an issue port in cycle I is in E1
during I, E2 during I+1, E3 during I+2 and E4 during I+3, and its result is on a
back-end result port in I+4. Signal names carry the cycle in which they are
valid (``_d``, ``_t2``, ``_d4``, ``_e3`` and so on). A signal with no suffix is
valid in the cycle it is asserted.

3. Unit interfaces
==================

3.1 Allocation
--------------

The load queue, store queue and disambiguator allocate at decode, in order,
from their own tail pointers. In cycle D each drives, per slot, the index given
to that slot and its tail pointer after the slot (``lq_top_tail_d``,
``sq_top_tail_d``, ``eau_top_fed_tail_d``). The pointers carry one wrap bit
above the index. ``lq_top_dec_ready_d`` and ``sq_top_dec_ready_d`` are high when
the group's loads and stores fit; each may depend on the group's op fields and
is low during reset.

Loads (``OP_LOAD``) take a load-queue entry. Stores, AMOs, LR, SC and fences
take a store-queue entry. No unit allocates for a group presented in a
recovery or flush cycle, and the top holds decode ready low then. Every
store-queue entry takes a disambiguator entry
while the disambiguator has room. An entry that is not a plain store or SC
(fence, LR, AMO) is resolved at allocation with an empty byte range, except
that AMOs are treated as stores of their size.

3.2 Kill
--------

``rvt_all_kill`` is combinational from the core's recover and flush inputs and
is valid in the recovery or flush cycle. On ``recover`` every unit drops entries
younger than ``rob_tag`` and restores its tail from ``tails``. Every entry in
T1, T2, D+3 and D+4 is younger than a recovering branch, because a branch
resolves no earlier than D+7. On ``flush`` every uncommitted entry is dropped.
Commits presented in the flush cycle are applied first. The disambiguator
keeps the entries of committed stores, which stay in the store queue. It
follows the store-queue commit index from ``core_lsu_commit.st_count`` as it
follows the head, matches each cycle's commits against the up to four entries
after its own commit pointer and restores its tail to that pointer on a
flush.

The load queue, store queue and disambiguator find their younger entries from
the restored tails. Only the tracker's learns and the early address unit's EIQ,
EIQ reads and hold-off compare ROB tags. The early address unit takes ages
relative to ``core_lsu_commit.oldest_tag`` registered in the cycle before,
whenever ``oldest_valid`` was set, which is the oldest uncommitted uop at the
start of the recovery cycle. The tracker ages a learn in the same way against
the start of the learn's own cycle (section 4.1). The tag given in the recovery
cycle itself cannot be used, because a branch that commits in its own recovery
cycle would leave every younger tag looking older than the branch, and those
entries would survive.

The kill reaches flop inputs and port valids only. Picks and searches run over
the state at the start of the cycle, and work picked from an entry killed in
that cycle is dropped in the next cycle, when the entry is no longer live.

The load-queue result ports and the store-queue completion port take their
kill from bits registered a cycle ahead. In each cycle the load or store that
can leave on such a port in the next cycle is placed against the head and
against the load-queue or store-queue tail of every checkpoint row as they
will stand then, and one kill bit per row is registered. A recovery therefore
only decodes its ``ckpt_id`` and selects a bit, which keeps the checkpoint read
and the pointer compare off the path from the recover input to the port. The
tracker gives the tails of every row as they will stand in the next cycle on
``rvt_lq_ckpt_tails_next`` and ``rvt_sq_ckpt_tails_next``. These are payload:
a row's tails are written only when a branch takes the row, are not reset, and
have meaning only for a recovery to a taken row. A kill bit computed from an
unwritten row is never selected. A flush keeps only the result of a load committed in its cycle, and only the
completion of a store committed before or in its cycle.

The ordered-start requests of the load and store queues are gated by
``flush`` alone. A request is raised only for the oldest uncommitted uop, and
a recovering branch is uncommitted at the start of its recovery cycle, so a
recovery never squashes the uop of a raised request. A candidate that becomes
oldest in the cycle its branch commits and recovers is squashed in that cycle.
Its kill reaches only the sequencer's state flops, and no request is raised
for it. The load-queue and store-queue checkers assert that a raised request
survives the kill of its cycle.

3.3 Tracker to early address unit
---------------------------------

``rvt_eau_mem_t2`` is registered at the end of T2 and is valid in D+3, one
element per decode slot. ``addr_known`` is set when the base was KNOWN, and
``vaddr`` is then the full virtual address. ``stack_base`` is set when the base is sp
or s0.

3.4 Stack-cache read ports
--------------------------

A stack-cache read port takes a request in cycle X, either from the early
address unit (``eau_sc_rd_req``) or from the load queue (``lq_sc_rd_req``), never
both. The load queue announces in X-1, on ``lq_eau_sc_busy``, the ports it will
use in X. The stack cache registers this announcement as the claim of the
port for its banks, so a request cancelled in X still reads the banks and gets
no response. ``eau_sc_rd_kill`` in X+1 cancels the early request of cycle X: no
response is given and no miss is sent. The response ``sc_lq_rd_rsp`` is valid in
X+1 and carries the two doublewords from ``paddr[5:3]`` onward (the second is
undefined when ``paddr[5:3]`` is 7), the hit flag and the request tag. On a miss
the stack cache sends the miss to the MHU in X+1 and reports ``miss_accepted``
and the MSHR index in the same response.

3.5 Data-cache load pipes
-------------------------

For each load pipe the load queue drives ``lq_dc_index_e2`` in E2 (virtual
address bits 11:0) and ``lq_dc_req_e3`` in E3 (physical address, size, tag; a
low valid cancels). ``dc_lq_rsp_e4`` is valid in E4 with hit, bank conflict,
miss acceptance and the same two-doubleword data as the stack cache. A bank
conflict or an unaccepted miss is replayed from the load queue. The banks are
claimed from the E2 index and the E3 tag compare, so a request cancelled in E3
still reads them and its response is not valid. Early
data-cache loads from the EIQ are offered on ``eau_lq_dc_req`` and enter E2 of a
pipe that no issue or reissue uses in that cycle.

3.6 Translation
---------------

``lq_dtlb_req`` and ``sq_dtlb_req`` are presented in E2 with the virtual
address. ``dtlb_lq_rsp`` and ``dtlb_sq_rsp`` are registered and valid in E3. A miss is registered and starts a walk in the next cycle when no walk is in
flight, or else waits for the wake of the walk in flight. A walk ends in the
cycle of its response on ``ptw_lsu_rsp``, and a miss looked up in that cycle
starts no walk. ``dtlb_all_wake`` pulses two cycles after the walk response.
A load takes a pulse seen in its E2, E3 or E4 as the wake of its miss and is
reissued, and a store takes one seen in its E2 or E3. Any later pulse wakes
every waiting entry of either queue. A walk that ends in
a fault leaves a record, so the retried lookup returns the fault.
``eau_dtlb_refill_req`` is a lookup only: a miss starts no walk. The response is
registered and carries the generation of the request. ``dtlb_eau_flush`` and
``dtlb_eau_gen`` tell the micro-TLB what to drop and the generation now current.
Page numbers on the refill port are VA[47:12], sign-extended for Sv39.

3.7 Forwarding and store resolution
-----------------------------------

``lq_sq_fwd_req_e3`` is presented in E3 with the physical address, the size and
the store-queue tail recorded at the load's allocation; stores before that tail
are older. ``sq_lq_fwd_rsp_e4`` is valid in E4. Byte i of ``byte_valid`` and
``data`` covers byte i of the 16-byte window that starts at the doubleword of
``paddr``. Each byte takes the youngest older store in the store queue or the
commit buffer that writes it. ``wait_data`` is set when a needed byte belongs to
a store whose data has not arrived, and the load then waits for
``sq_lq_data`` with that index. A store's first ``sq_lq_data`` pulse is sent
even in the cycle the store is squashed, because only younger loads wait for
its data and the same kill squashes them.

``sq_all_resolve`` is valid in the cycle the store pipe writes a store's
physical address (one part of a split store per pulse, ``bytes`` bytes from
``paddr``). The load queue searches it against younger performed loads, and
the disambiguator marks the entry resolved. ``valid`` is low for a store
squashed in that cycle. ``order_valid`` is the same pulse without the squash,
and only the load queue's replay search and its in-flight event match read
it. A squashed store meets only younger loads, which are squashed in the same
cycle and lose the mark at the pending flops and at the next cycle's picks.

Bytes of the window past the end of the load's line are never valid, and
bytes of non-cacheable stores are never forwarded. ``wait_data`` arises only
from AMO and SC entries, because a plain store's data arrives with its
address, and the ``sq_lq_data`` pulse for an index never coincides with the E4
of a wait on that index.

``sq_eau_to_cb`` counts store-queue entries freed at the head this cycle. The
store-queue head resets to 0 and advances only by these counts.
``sq_eau_inflight`` is the store-queue occupancy. ``sq_eau_empty`` is high when
the store queue holds no entry other than fences and the commit buffer is
empty. A fence has no address and holds no early load in builds without the
disambiguator. ``sq_lq_drained`` is high when the store queue holds no
committed entry and the commit buffer is empty. The load queue starts a
non-cacheable load only while it is high and no store-queue uop commits in
that cycle, because a store committed in that cycle is not yet counted. ``eau_cb_probe_d4`` asks,
in D+4, whether any commit-buffer byte overlaps a claimable load, and
``cb_eau_probe_hit_d4`` answers in the same cycle.

3.8 Commit-buffer drain and atomics
-----------------------------------

The commit buffer writes one doubleword part a cycle with byte enables to the
cache the store was steered to (``cb_sc_wr_req`` for sp and s0 bases when the
stack cache is built, ``cb_dc_wr_req`` otherwise), with valid and ready. Each
accepted write gets one response, in order: ``done`` when written, or a miss
with ``miss_accepted`` and the MSHR index. A write whose miss was not accepted
is retried after ``mhu_all_mshr_free``. No cache port reports ``miss_accepted``
with an MSHR whose wake pulsed more than one cycle earlier. Data on the atomic
and non-cacheable ports is right-aligned.

AMOs, LR and SC are sent by the store queue to the data cache on
``sq_dc_amo_req`` only when they are the oldest uncommitted uop, every older
store has left the store queue and the commit buffer, and the core has granted
the start. The data cache obtains the line in M, performs the operation and
answers with the old value or the SC result. The reservation is held in the
data cache by physical line address, is set by an LR that reads its line in
M or E and is cleared by SC and by every ``mhu_all_inval`` of its line.
Migration of the line does not clear it.
An atomic whose miss is answered by an L2 error wake completes with an access
fault and no data, and the store queue pulses ``sq_dc_resv_clear`` in the next
cycle, which clears the reservation whatever its line.

The data cache registers its atomic response, so the MSHR an atomic joins can
wake in the cycle the response arrives, and the sequencer checks that wake as
well as later ones. The commit buffer gets its drain responses in the cycle
the MHU takes the miss, and an MSHR refuses misses from its wake until it is
released, so a drain response never names an MSHR that woke in that cycle or
the one before. The commit buffer still handles both cases.

3.9 Miss handling
-----------------

Miss ports are numbered 0 and 1 (data-cache load pipes), 2 (data-cache store and
atomic), 3 and 4 (stack-cache read ports) and 5 (stack-cache write).
``mhu_cache_miss_rsp`` is combinational in the cycle of the request and gives
acceptance (new or merged MSHR) and the index. ``mhu_all_wake`` pulses when an
MSHR ends, with the line installed or with an error. ``mhu_all_mshr_free``
pulses when an MSHR is freed. ``mhu_all_inval`` reports every line invalidated
by a snoop or evicted to the L2, from either cache. Migrations are not reported.

An installed line stays with its MSHR until the first waiter, the access whose
miss allocated the MSHR, has completed or is gone. The MHU learns this from
the signals below.

=====================  ===  ==========================================================
Signal                 Dir  Meaning
=====================  ===  ==========================================================
lq_mhu_miss_idx[4]     in   load-queue index behind load miss ports 0, 1, 3 and 4, in
                            the cycle of the miss, and 0 in a cycle with no cache
                            response on the port. It is payload, qualified by
                            ``valid`` of the cache's miss request on the same port
                            (``dc_mhu_miss[0:1]``, ``sc_mhu_miss[0:1]``)
lq_mhu_settled[64]     in   entry has its data or fault or the first part of a
                            line-crossing load, waits for store data, or is free
cb_mhu_dc_write        in   line of a commit-buffer write taken by the data cache
cb_mhu_sc_write        in   line of a commit-buffer write taken by the stack cache
dc_cb_wr_rsp           in   answer to each data-cache write, in order
sc_cb_wr_rsp           in   answer to each stack-cache write, in order
sq_mhu_atomic_done     in   an AMO, LR or SC has completed
=====================  ===  ==========================================================

A miss at port 2 that has no commit-buffer answer in its cycle comes from an
atomic. The MHU keeps the lines of at most four commit-buffer writes in flight
at each store port, and a write answered with ``done`` completes a waiting
write of its line. While the line is held, every miss on it is refused and
retried after ``mhu_all_mshr_free``, which also absorbs a miss whose tag read
came before the install. A snoop or an eviction of the held line ends the
hold. An install in S for an MSHR with write intent sends a GetM at once and
does not wake the waiters until that grant is installed.

For the S hint of a GetM the MSHR also looks up the requesting cache through
its coherence port, with ``read``, ``inv`` and ``down`` low, and sends the
GetM only after that answer. The hint is set when the answer was S and no
snoop invalidation of the line has been seen since the lookup was sent, and
it is cleared by such an invalidation until the GetM is first offered.

The coherence port of each cache (``mhu_dc_coh_req``, ``mhu_sc_coh_req``)
looks up one line. When it hits, the old state and, with ``read``, the line
data are returned, and then the line is invalidated (``inv``) or taken to S
(``down``). ``snoop`` marks a request made for an L2 snoop. The cache gives
the port priority over its own traffic and answers in order. A fill
(``mhu_dc_fill``, ``mhu_sc_fill``) installs a whole line with its state. The
cache picks the victim and reports a valid victim on its victim output, which
the MHU always accepts because it reserves writeback space before the fill.
``fill_done`` reports the installed line's MSHR and the way it took.
``mhu_dc_hold`` gives the line of the shared hold register (section 3.10)
while it holds, and the data cache never picks that line as a victim.
``mhu_dc_load_hold`` and ``mhu_sc_load_hold`` carry one record a MSHR, with
the set and way of its install while the MSHR keeps a load or store install
hold in that cache, and the cache never picks a way so named in that set. The
records are driven from flops only.

The writeback buffer counts the snoop answers that start on the
snoop-response channel while one of its entries waits to be sent, and clears
the count when an eviction starts. At two (``EVICT_AHEAD``) it raises
``wb_snoop_evict_due``, which keeps ``lsu_l2_snp_ready`` low until an eviction
starts. Between two eviction starts at most four answers therefore go, each
of at most two beats.

Snoops are accepted while fills are on the ports, unless the offered line is
one of them. The MSHR table keeps the line of each fill in flight in a
register of its own (``mshr_snoop_fill_dc``, ``mshr_snoop_fill_sc``), and the
snoop pipeline compares the offered line with these beside the shared hold
line, so no MSHR select lies on the path from ``l2_lsu_snp`` to
``lsu_l2_snp_ready``. No fill starts while a snoop is accepted or has a
lookup outstanding, so the probe of the line buffers never meets a line that
left its fill buffer during the lookup. A stack-cache victim and a snoop
invalidation would share the first ``mhu_all_inval`` notice, so the snoop
pipeline holds its combine step in a cycle with a stack-cache victim. A
victim that reaches the writeback buffer while a snoop of its line is open
is marked, and its notice is not started until that snoop is answered,
because the snoop may have taken the line to S before the fill chose it.

The fill priority of the Interface Specification (section 7) is kept in the
snoop pipeline, with a 4-bit count and a priority flag for each fill port.
The MSHR table reports whether any line waits for each port
(``mshr_snoop_fill_dc_due``, ``mshr_snoop_fill_sc_due``), and the writeback
buffer reports its room. The count and the flag are flops, and the flag is
qualified only by the port's fill register and the writeback buffer's room,
both of them flops, so the priority adds no input-to-output path to
``lsu_l2_snp_ready``.

3.10 Snoop holds
----------------

The snoop holds of the Interface Specification (section 7.1) are kept in
``wd_mhu_hold``, which the MSHR table (``wd_mhu_mshr``) instantiates and
which reads every MSHR entry and its next state. One register holds the
line, the kind (install, LR lookup or reservation), a 6-bit count and a flag
for the one restart of the count by the SC. A second register keeps the
line of a snoop that was offered when a hold ended, until the L2 takes that
snoop or withdraws it, and a hold of that line cannot start while it is
kept. The snoop pipeline drops
``lsu_l2_snp_ready`` while the offered snoop is for the held line, as for
any other hold. Starts and hand-overs are decided in one cycle from the
fields below, which the data cache's atomic engine drives from flops, so
that the snoop ready never depends on the shared pipe.

The load install hold is a flag and a 4-bit count in every MSHR, and the
store install hold uses the same flag and count. The flag is set in the cycle
after a fill done on either cache port for an MSHR whose first waiter is a
load or a commit-buffer write, when the MSHR enters its hold phase with that
waiter still in place. It is cleared in the cycle after the first waiter is gone,
the MSHR leaves its hold phase or the count runs out. The way reported with
the fill done is kept beside the flag for the victim records. A third
register keeps
the line of a snoop that was offered when a load hold ended, with the same
rule as the second register, and each of the two blocks starts of both kinds
on its line. A start of the shared register is also refused while a set
load flag's line is offered a snoop, so the start reads the load flags and
not the MSHRs' next state, which depends on the snoop probe of the same
cycle. Every MSHR's line is compared with the offered snoop and the
result registered. The hold block drives ``mshr_snoop_load_hold`` from flops
only: high while any load hold is set and either the offer is in its first
cycle or the registered compare finds a set flag on the offered line.

The fields of ``dc_mhu_resv`` are listed below.

============  ===  ==========================================================
Field         Dir  Meaning
============  ===  ==========================================================
look_start    in   an LR entered the atomic engine in the previous cycle
look          in   an LR waits for or is in its lookup of the shared pipe
look_line     in   line of the atomic engine's request
set           in   an LR set the reservation in the previous cycle
sc_start      in   an SC of the reserved line entered the engine in the
                   previous cycle
valid, line   in   the reservation and its line
============  ===  ==========================================================

LRSC_HOLD is 64 cycles because a constrained loop needs about 20 cycles from
the LR's perform to the SC's start (the LR completes and commits, up to 16
integer uops commit at four a cycle, and the SC reaches the head and is
granted its start), which leaves a margin of about three times for
writebacks that hold commit back.

4. Contract figures
===================

4.1 Tracker
-----------

A learn presented in cycle L is registered and applied in L+1. It is dropped
when a recovery in cycle L squashes its uop, with ages taken from the oldest
uncommitted tag at the start of L, because a uop can write back and commit in
the same cycle and would otherwise look younger than the branch. A learn whose
uop is squashed by a recovery in L+1 is still applied in L+1. ROB tags are
unique in flight, so only state that this recovery discards can wait on its
tag (T1, T2, registers written since the checkpoint and the rows of younger
branches). The group in T2 in L+1 sees it through the bypass, and the LVT and
the checkpoints hold it at the end of L+1. ``rvt_eau_mem_t2.fed_ptr`` is the
disambiguator tail after the slot, so a store's own entry is ``fed_ptr - 1``. AMO, LR and SC appear on
``rvt_eau_mem_t2`` with ``RES_INELIGIBLE``. An AMO or SC whose base is KNOWN
has ``addr_known`` high and its base as ``vaddr``, so the early address unit
resolves its disambiguator entry in D+3 like a store's. An LR writes no byte
and keeps ``addr_known`` low. Only a load with a resolution cause other than
``RES_INELIGIBLE`` is an early-load candidate. Fences do not appear. ``rvt_regs_evt`` is registered and counts the loads of the T2
group in D+3.

Each checkpoint holds an 8-bit version for every register, the full state of
sp, s0, gp and tp (state, tag, raw value and delta) and the queue tails. Known
bits of the other registers are not stored. A register whose version matches
the checkpointed one has not been written since the branch, so its current
state is the state it had at the checkpoint, advanced only by learns of
producers older than the branch, and it is kept. A register whose version
differs becomes UNKNOWN, or takes the stored state if it is a base. No
recovery outcome depends on a stored known bit, so none is kept.

A register holds a raw value and a delta, so neither a learn nor a recovery
needs an adder, and the add happens in T2 of the next group that reads the
register. A checkpoint base that is PENDING captures the raw value from the
learn ports until it is overwritten, and a checkpoint written in T2 takes the
learns applied in that same cycle, so a producer that writes back in any cycle
relative to the branch is seen.

The version of a register counts its writes at T2 modulo 256, and a recovery
sets every version to the checkpointed one. The version match is exact only
while fewer than 256 writes of one register separate a live checkpoint from
the current state. Every write counted since a live checkpoint is made by a
uop that is younger than the branch and still in flight, because a recovery
to a younger branch returns the versions to that branch. The ROB holds 256
uops, the branch included, so at most 255 such writes exist and a written
register never shows the checkpointed version again. The tracker checker
keeps an unwrapped count of writes per register and asserts that the LVT
version equals it modulo 256 and that it exceeds the count saved in any live
checkpoint by less than 256.

Two build parameters narrow the tracker's own ports for a layout at reduced
size. ``DECODE_SLOTS`` (1 to 4) sets the slots of the decode group and of the
T2 results, and ``LEARN_PORTS`` (1 to 9) the learn ports, of which the first
are kept. The missing slots are held empty inside, so the tables and the
chains keep the code of the full size. The block always uses the defaults of
4 and 9.

4.2 Load queue
--------------

Result ports 0 and 1 carry only early stack-cache hits: port p answers
stack-cache read port p in D+6 when the read was in D+4. Ports 2 and 3 carry
everything that leaves back-end pipe 0 and 1 in I+4: issued and reissued
loads (claimed loads after a miss included), early data-cache loads from the
EIQ, faults and non-cacheable data.

Each entry holds a performed bit and a replay mark. The bit is set by an E4
outcome with data, and by a claim at D+4. It is cleared by an early
stack-cache answer without a hit and by an E4 outcome that sends the load to
wait or to reissue, unless the entry holds the first part of a line-crossing
load. The ordering search sees the cleared bit in the cycle of that answer.
Allocation clears both, and a kill or commit clears the mark, so an entry
used again never carries the state of its last load.
The mark is set by an event that meets the performed load and is kept while
the bit stays set, until the entry is committed or squashed. A mark on a load
in E3 is kept into E4 and dropped there unless the load performs. Every cycle the
ordering search reads the marks and ROB tags of the first eight places from
the head one by one, and searches the rest of the queue once for its oldest
marked entry, with a prefix-OR priority search from the head, a
wrap-around second search, an AND-OR read of the tag and an OR encode of the
entry. The far search leaves out the loads that are in E4 in that cycle,
because whether such a load performs is known only late in the cycle, behind
the store queue's forwarding response. Instead each pipe registers the entry
and ROB tag of its E4 load when the load is marked and lies beyond the first
eight places. A load counts as marked there when it performed before E4 (the
first part of a line-crossing load, for example) or performs in E4. These results, the head, the cycle's ``ld_count`` and
the kill mask are registered. In the next cycle the oldest of the far result
and the two E4 loads, by place from the registered head, fills the ninth
slot. The load shown in a cycle is registered as well and placed in the next
cycle at its own place, or in the ninth slot when it is the oldest there, so
a load whose read returns no data in the cycle it is first shown stays
shown. A load once shown has a stand bit that keeps its mark, performed or
not, until it commits or is squashed. The load shown for a commit count k is
the first one of the nine slots
that is still live and at least the registered count plus k places behind
the registered head, so the replay output is a 5-input multiplexer behind
logic that reads only flops. Neither the kill nor the
commit count of a cycle reaches the search, and the far search reads the
invalidation and eviction notices only from their register. A pick squashed in its own cycle
is dropped in the next cycle, and because a kill takes every load from some
place to the tail, no other load is owed in its place. A load squashed in a
cycle still makes that cycle's cache, translation and forwarding requests. It
is dropped at the next stage's valid flop and before its result flop, and a
read answered in E4 for a load squashed in E3 reports its entry settled to the
MHU for one cycle. That cycle is right only because both caches present a
load miss exactly one cycle after its E3 request, which their checkers assert
(``a_ld_miss_next_cycle`` and ``a_lq_miss_next_cycle``).

A store resolution in cycle c that hits a performed load, or a load in E4,
marks it in c and shows its replay in c+1. A hit on a load in E3 shows it in
c+2. The store queue therefore completes a store no earlier than two cycles after
its last ``sq_all_resolve`` pulse. An invalidation or eviction notice of cycle c
is registered and compared in c+1, and its replays are shown from c+2. A load
that performs in c, in E4 or by a claim, has its performed bit set by then and
is met like any older load. The MHU reports an invalidation at least one cycle
before the snoop answer leaves. The load queue treats wake events of the
cycle of a load's E4, and of the cycle before, as already seen, so the MHU
never reports ``miss_accepted`` with an MSHR whose wake pulsed more than one
cycle earlier. Non-cacheable read data is right-aligned. 32-bit FP loads are
NaN-boxed.

The number of entries is the parameter ``ENTRIES`` of ``wd_lq``. The block
uses the default of 64, and the unit alone can be built with any power of two
from 8 to 64 for layout at reduced size. Ports, indices and pointers keep the
widths of the 64-entry queue. Pointers wrap at 128, so an entry is the low
bits of its pointer at every size, and ``lq_mhu_settled`` reports the entries
above a reduced size as settled.

4.3 Stack cache
---------------

A read that loses its banks to a coherence lookup, a fill's victim pick or a
partial write's read answers ``conflict`` with no miss, and the load queue
replays it. A read of a line whose accepted fill has not reported
``fill_done`` also answers ``conflict``. The coherence port takes one request
a cycle and answers exactly 2 cycles after acceptance. A hit in M always
returns the line data. Fills run one every 2 cycles, and ``fill_done`` and the
victim are given in the same cycle. The write port holds a stage and a skid
entry. Its response leaves one cycle after the decision, and a ``done`` in
cycle t means the banks were written at the end of t-1. The MHU sends no
coherence request for a line whose fill is accepted and not done, sends fills
only in a state other than I, and refills a present line only while it is in
S, which rewrites the line in place with no victim.

A fill's victim is the lowest invalid way of its set, or else the least
recently used way of those not held for a load. The held ways come from
``mhu_sc_load_hold`` through a register updated while a fill is taken or
waiting, and the way written in the cycle a fill is taken counts as held for
that fill's first pick, because the hold of its load starts a cycle later.
When every way is valid and held, the pick waits, and the fill keeps the
port until a hold ends (Interface Specification, section 7).

The number of sets is the parameter ``SETS`` of ``wd_sc``, 32 at the block.
The unit alone can be built with any power of two from 2 to 32 sets for
layout at reduced size. Set, row and tag widths follow the set count, and the
ports, the four ways and the coherence and migration behaviour are the same
at every size.

4.4 Data cache
--------------

The coherence response is valid exactly 3 cycles after acceptance, and
``dc_mhu_coh_ready`` is low for at most three cycles in a row while a request
waits: one for a line read in S2, one for the turn of an atomic op and one for
the partial write of a word SC in S2. A
fill must be held until ``dc_mhu_fill_ready``, which is given in the install
cycle together with ``fill_done``. A fill takes at least 5 cycles, 7 with a
dirty victim, and is sent only for a line absent from the data cache or held
there in S. Coherence requests are taken while a fill is in flight. The fill's
bank steps wait while a coherence lookup is in S2 or reads the upper half of
its line in S3, and its entry into S1 and its tag write wait in a cycle with a
coherence request, so each lookup delays the fill by at most 3 cycles. The MHU
sends no coherence request for the line of the fill in flight. A lookup that
meets the fill's victim before the victim leaves the set sees the victim's
state, and the victim report then carries the state the lookup left (none
after an invalidation). A clean victim is reported in the cycle after the
fill's compare, a dirty one in the cycle after its second bank read, so the
MHU matches a coherence miss against its writeback buffer including a victim
that arrives in the same cycle. Each commit-buffer write is answered exactly 2
cycles after acceptance, and ``dc_cb_wr_ready`` depends on ``paddr[4:3]``. The
write is visible to loads whose E3 follows the response cycle, so the commit
buffer forwards the entry through the response cycle. An SC with no valid
reservation fails at once. An MSHR that brings a line back is woken only after
any ``mhu_all_inval`` for its earlier loss has been reported.

An atomic op that was refused for a cycle takes the next cycle of the shared
pipe ahead of coherence requests and fills, unless a fill is in flight. No
fill enters the pipe while the atomic engine holds an AMO, LR or SC, nor from
the install in M or E of the line an atomic missed on until the engine takes
that atomic again, for at most ATOMIC_HOLD cycles. With no fill in flight an
atomic op therefore waits at most 2 cycles for the pipe, so an installed
atomic completes within its install hold (Interface Specification, section
7.1) under any stream of coherence lookups.

A fill's victim is an invalid way if the set has one. Otherwise it is the
pseudo-LRU way, unless that way is pinned by a pending upgrade or held, in
which case it is the lowest way that is neither. When every way that is not
held is pinned, held ways are still skipped. The line of the atomic in the
engine counts as held. The way of the shared hold is
found in the fill's tag compare cycle by comparing the line on
``mhu_dc_hold`` with the tag row already read for the fill. The ways held
for loads are looked up in S1 from ``mhu_dc_load_hold`` by the fill's set and
registered into S2, which is exact because a load hold starts in the cycle
after its install and the next fill enters S1 two cycles after that install
at the earliest. When every way of the set is valid and held, the fill leaves
S2 with nothing written, its port stays busy and the MHU keeps offering it,
so it takes its next turn on the shared pipe and chooses again.

An LR holds its line from the second cycle after it enters the engine, which
can be after a fill has chosen that line as a dirty victim. Such a fill gives
up the victim before its second bank read and leaves the pipe as a waiting
fill does. It chooses again once the LR has left the engine, when the hold
covers the line, so no victim is reported while its line is held.

The number of ways is the parameter ``WAYS`` of ``wd_dc``, 8 at the block.
The unit alone can also be built with 2 or 4 ways for layout at reduced size.
The set count, the tag width and the ports do not change. Each tag copy stays
one 64x256 macro with the unused columns tied off, and each data bank holds
256 rows of 64 bits for every 2 ways. The pseudo-LRU tree, the victim choice
and the coherence rules are those of the full size, applied to the ways
present.

4.5 DTLB
--------

``core_lsu_sfence.valid`` falls in the cycle after done. The flush waits for
``sq_dtlb_drained``, then flushes, sends ``dtlb_eau_flush`` and steps the
generation in one cycle, and done follows a cycle later. ``dtlb_all_wake``
pulses 2 cycles after the walk response. In bare mode or with effective
privilege M the refill port answers with an identity 4 KB entry, and any
change of privilege or satp flushes the micro-TLB and steps the generation.

A leaf whose PPN is wider than ``PPN_W`` is installed with a flag beside its
entry. A lookup that hits it runs the permission check and returns the access
fault only when that check passes. The refill port answers a miss for it,
because a micro-TLB entry has no place for the access fault.

The number of entries is the parameter ``ENTRIES`` of ``wd_dtlb``, 48 at the
block. The unit alone can be built with 2 to 48 entries for layout at reduced
size, and the round-robin victim wraps at the last entry.

5. Arbitration
==============

Every place where several requesters that stay asserted compete for one
resource uses one of three orders. A rotating pick serves from the requester
after the last one served, so a requester waits for each other one at most
once. An age pick serves the oldest uop first, so the oldest requester always
makes progress. A fixed pick is used only where the requesters that can
outrank a waiting one are limited, either because each drops after one grant
and cannot return soon, or because they belong to the instruction window,
which stops refilling while the waiting access holds up commit.

The picks are listed in the table below. A choice among free resources (a
free MSHR, writeback entry, commit-buffer entry, TLB entry or cache way) and a
pick among matches that are one-hot by construction (a line has one MSHR at
most) are not arbitration and are left out. The MSHR picks of the lookups,
requests, fills, wakes and grant acknowledgements are made in ``wd_mhu_arb``,
which the MSHR table instantiates.

========================  ===========  ============  ====================================================
Pick                      Unit         Order         Why no requester waits without bound
========================  ===========  ============  ====================================================
MSHR lookups, each cache  wd_mhu       rotating      at most 15 other lookups are taken first
GetS and GetM             wd_mhu       rotating      at most 15 other requests are taken first, and an
                                                     offered request stays offered until the L2 takes it
Fill port, each cache     wd_mhu       rotating      at most 15 other fills start first (Interface
                                                     Specification, section 7)
MSHR wakes                wd_mhu       rotating      a wake is sent every cycle, so a due wake is sent
                                                     within 16 cycles
Grant acknowledgements    wd_mhu       rotating      at most 15 other acknowledgements are taken first
                                                     (Interface Specification, section 7)
Writeback-buffer drain    wd_mhu       rotating      at most 7 other evictions start first
Miss allocation           wd_mhu       lowest port   a refused miss is replayed or retried, the ports
                                                     ahead of it carry loads and stores of the window,
                                                     and load pipe 0 carries the oldest ready load
Coherence port            wd_mhu       snoop first   a snoop holds one of two slots until it is
                                                     answered, so snoops take the port in at most two
                                                     cycles in a row
L2 request channel        wd_mhu       non-          a non-cacheable access belongs to the oldest
                                       cacheable     uncommitted uop, so at most one is outstanding, and
                                       first         the next is not offered before its response
                                                     returns and its uop commits
Snoop-response channel    wd_mhu       answer first  at most two snoops are open, and every message
                                                     boundary without an answer ready starts an
                                                     eviction. Once two answers have gone ahead of a
                                                     waiting eviction no snoop is accepted until an
                                                     eviction starts, so an eviction waits for at most
                                                     four answers between two evictions and for seven
                                                     other evictions (Interface Specification,
                                                     section 7)
Snoop slot finish         wd_mhu       lowest slot   the two slots finish in acceptance order, and each
                                                     leaves the pick when it finishes
Shared tag port           wd_dc        coherence     coherence as above, except that an atomic op
                                       first         refused for a cycle goes first; fills and
                                                     commit-buffer writes or atomics take turns, no
                                                     fill starts while an atomic is in the engine, and
                                                     an atomic starts only with the commit buffer empty
Data banks                wd_dc        shared op,    the losing load is replayed; the shared-port ops
                                       then pipe 0   ahead of it are limited as above, and pipe 0
                                                     carries the oldest ready load
Load reissue              wd_lq_pick   age           pipe 0 takes the oldest ready load and pipe 1 the
                                                     youngest; reissues go ahead of new issues, which
                                                     are younger and come from the window
Early data-cache loads    wd_lq        back end      an EIQ load takes an E2 slot that no issue or
                                       first         reissue uses; its claimed load holds up commit, so
                                                     the back-end issues from the window run out
Replay port               wd_lq_order  age           the oldest marked load is shown, and the core
                                                     flushes from it
Stack-cache read ports    wd_sc        back end      as for early data-cache loads, and the EIQ offers
                                       first         its oldest stack loads
Stack-cache bank reads    wd_sc        coherence,    coherence as above; a fill takes the banks for one
                                       fill, write   line, and the fill and write ports take turns
Early-issue queue         wd_eau       age           the oldest entry is offered to each port
Micro-TLB refill          wd_eau       age           a lookup is asked once, and a load that misses is
                                                     dropped to the normal path and does not wait
Store-pipe retry          wd_sq        lowest index  a retried store asks again only after another DTLB
                                                     miss and walk; the new issues ahead of it come from
                                                     the window, which stops refilling while the store
                                                     is unfinished
Store completion port     wd_sq        store pipe    a completion held by the sequencer stops issues and
                                       first         retries into the store pipe, so it leaves within
                                                     five cycles, once the stores in the pipe have left
Commit-buffer drain       wd_cb        rotating      at most 7 other entries drain a part first; within
                                                     an entry the lowest pending doubleword goes first,
                                                     and an entry holds 8
Bus-error report          wd_cb        lowest entry  each dropped entry reports once, and the buffer
                                                     holds 8
DTLB walk start           wd_dtlb      rotating      a miss waits for at most one walk of each other
                                                     port
========================  ===========  ============  ====================================================

===========================================
Wodonga-LSU Interface Specification
===========================================

1. Overview
===========

Wodonga-LSU is the load-store subsystem of a 4-wide out-of-order RV64GC core.
It sees every decode group, tracks register values so that loads and stores
with a known base get their addresses at decode, issues those loads early into
an 8 KB stack cache or the 32 KB L1 data cache, runs the back-end load and
store pipelines, and ends at a MESI port on the L2. It holds 64 loads and 48
stores. Fetch, decode, rename, the ROB, the integer pipes, the page-table walker
and the L2 lie outside and talk to the block through the ports below.

The scheme is the one of *Early Load Address Resolution Via Register Tracking*
(Bekerman et al.), sections 2 and 3, carried over to RISC-V: the trackable
operations are addi, lui, auipc, mv, li and the x0 idioms, and sp, s0, gp and tp
are the tracked bases.

In this document D is the cycle in which a group is accepted on the decode
port, and the core dispatches it at D+6. I is the cycle in which a load or
store is accepted on an issue port.

2. Clock, reset and build options
=================================

2.1 Clock and reset
-------------------

The block has one clock, ``clk_i``, with a 2.5 ns target at the ASAP7 slow
corner, and one active-low asynchronous reset, ``rst_ni``, which must be
released synchronously to ``clk_i``. There is a single clock and reset domain.
The two signals are listed below.

==========  ===  =====  ==============================================================
Signal      Dir  Width  Meaning
==========  ===  =====  ==============================================================
clk_i       in   1      block clock, every port is sampled on its rising edge
rst_ni      in   1      asynchronous reset, active low, released synchronously
==========  ===  =====  ==============================================================

While ``rst_ni`` is low every ready and valid output is low and no port accepts
a transfer. This includes the ``valid`` field of every output struct,
``lsu_core_sfence_done`` and ``lsu_core_buserr_irq``. Inputs that no ready
guards (writeback, commit, flush, recovery, start grant, system state, sfence
request, register requests and walk responses) are ignored. The value of each
port in reset and in idle cycles after reset is given in section 3, together
with the classes of output, and the class of every unit output in section 10.
Reset has the following effect on each unit.

===================  ==========================================================
Unit                 State after reset
===================  ==========================================================
Tracker              x0 KNOWN zero, every other register UNKNOWN
Checkpoints          no checkpoint valid
Early address unit   micro-TLB empty, EIQ empty, no hold-off, generation 0
Disambiguator        empty
Load queue           empty, head and tail at entry 0
Store queue          empty, commit buffer empty, no reservation
Stack cache          every line invalid, LRU cleared
Data cache           every line invalid, LRU cleared, no reservation
DTLB                 empty, no walk in flight
Miss handling        every MSHR, writeback and migration buffer free
Registers            fields at the reset values of section 9, counters zero
===================  ==========================================================

RAM contents are not reset, and no RAM is read before a fill writes it. Ready
outputs are driven from reset flops, and ``lsu_l2_snp_ready`` also depends on
its valid and the offered line (section 7). A ready that is high in idle cycles
is high from the first rising edge of ``clk_i`` at which ``rst_ni`` is high,
and a transfer presented before that edge is not accepted. A transfer
presented in the first cycle after that edge is accepted when its ready is
high, so an access in that cycle is legal and completes normally. Because no
state survives reset, the L2 must treat a reset of the block as the loss of
every line it holds, and the core must not reset the block while it expects
a result. The L2 and the walker must also drop every
transaction they have open with the block when it is reset. No response or
walk response to a request made before the reset, and no snoop offered before
it, is offered after it.

2.2 Build options
-----------------

Three parameters of ``wd_lsu`` select the build. Every one of the eight
combinations is linted, elaborated and tested.

===============  ========  =====================================================
Parameter        Default   When 0
===============  ========  =====================================================
TRACK_ALL_GPRS   1         only sp and s0 are tracked, other bases never known
STACK_CACHE      1         no stack cache, every access goes to the data cache
FED              1         no disambiguator, an early load is claimed only
                           when no store is in flight from decode to its
                           cache write
===============  ========  =====================================================

3. Ports
========

All ports are synchronous to ``clk_i``. Port types are the packed structs of
``wd_pkg``, and widths are in bits, given as elements times bits for an array.
A valid/ready transfer happens in a cycle in which both are high. A valid,
once raised, must be held with stable content until the transfer. Ports
without a ready are always accepted.

Every output bit of the block and of its units belongs to one of the classes
below. The class of each top-level field is given in section 3.10 and that of
each unit output in section 10.

=======  ===============================================  =====================================
Class    Outputs                                          Value in and after reset
=======  ===============================================  =====================================
ready    a ready, named ``*_ready`` with or without a     low in every reset cycle, then any
         cycle suffix
valid    a valid, request, kill, pulse or event count     low in every reset cycle and in every
                                                          idle cycle after reset
level    state, or the answer to a request given in the   known (0 or 1) from the last reset
         request's own cycle                              cycle on
payload  an index, address, data or flag that a valid     no meaning while its qualifier is low,
         qualifies (its qualifier)                        and may be unknown in reset
=======  ===============================================  =====================================

Unless a table names another qualifier, the payload fields of a struct are
qualified by its ``valid`` field. An idle cycle is one in which no input
presents a transfer. The handshake of each port, its value while ``rst_ni`` is
low and its value in idle cycles after reset are listed below. Data fields not
named in the last two columns carry no meaning in reset.

===============================================  ======================================  ============================  ==================================
Ports                                            Handshake                               In reset                      Idle, after reset
===============================================  ======================================  ============================  ==================================
core_lsu_dec_valid_d, lsu_core_dec_ready_d       valid and ready                         ready low                     ready high
core_lsu_dec_uop_d                               qualified by the decode transfer        ignored                       ignored
lsu_core_alloc_d                                 meaningful only in a decode transfer    no meaning, ready is low      no meaning, no transfer
lsu_core_elim_t2, lsu_core_claim_d4              ``valid`` field, no ready               ``valid`` low                 ``valid`` low
core_lsu_ld_issue, lsu_core_ld_issue_ready       ``valid`` field and ready, per pipe     ready low                     ready high
core_lsu_st_issue, lsu_core_st_issue_ready       ``valid`` field and ready               ready low                     ready high
lsu_core_result, lsu_core_st_done                ``valid`` field, no ready               ``valid`` low                 ``valid`` low
core_lsu_wb, core_lsu_recover, core_lsu_flush    ``valid`` field, no ready               ignored                       taken
core_lsu_commit                                  counts sampled every cycle              ignored                       taken
lsu_core_replay                                  level, shown every cycle                ``valid`` low                 ``valid`` low
lsu_core_start_req, core_lsu_start_grant         request held until a one-cycle grant    request low, grant ignored    request low
core_lsu_sys                                     level, sampled every cycle              ignored                       taken
core_lsu_sfence, lsu_core_sfence_done            request held until the cycle after      done low, request ignored     done low
                                                 a one-cycle done
core_lsu_reg_req                                 ``valid`` field, no ready               ignored                       taken
lsu_core_reg_rsp                                 ``valid`` the cycle after a read        ``valid`` low                 ``valid`` low
lsu_core_buserr_irq                              level                                   low                           low
lsu_ptw_req, ptw_lsu_req_ready                   ``valid`` field and ready               ``valid`` low, ready ignored  ``valid`` low
ptw_lsu_rsp                                      ``valid`` for one cycle, no ready       ignored                       taken
lsu_l2_req, l2_lsu_req_ready                     ``valid`` field and ready               ``valid`` low, ready ignored  ``valid`` low
l2_lsu_snp, lsu_l2_snp_ready                     ``valid`` field and ready               ready low                     ready low until a snoop is offered
lsu_l2_srsp, l2_lsu_srsp_ready                   ``valid`` field and ready               ``valid`` low, ready ignored  ``valid`` low
l2_lsu_rsp, lsu_l2_rsp_ready                     ``valid`` field and ready               ready low                     ready high
lsu_l2_ack, l2_lsu_ack_ready                     ``valid`` field and ready               ``valid`` low, ready ignored  ``valid`` low
===============================================  ======================================  ============================  ==================================

Section 2.1 gives the first cycle in which a ready can be high. An idle cycle
after reset shows no eliminations, claims, results, replays, requests or
walks, because none of them arises without a transfer, and
``lsu_core_buserr_irq`` stays low until a committed store is dropped (section
9).

3.1 Decode and allocation
-------------------------

The core presents a group of up to four uops in program order.

=======================  ===  ============  ========  ================================================
Signal                   Dir  Type          Width     Meaning
=======================  ===  ============  ========  ================================================
core_lsu_dec_valid_d     in   logic         1         a group is presented
lsu_core_dec_ready_d     out  logic         1         the group is accepted (cycle D)
core_lsu_dec_uop_d[4]    in   wd_dec_uop_t  4 x 141   slots in program order, slot 0 oldest
lsu_core_alloc_d[4]      out  wd_alloc_t    4 x 14    LQ and SQ index of each slot, valid in D
=======================  ===  ============  ========  ================================================

The fields of ``wd_dec_uop_t`` are listed below, in the order of the struct
(section 3.10).

============  =====  ==============================================================
Field         Width  Meaning
============  =====  ==============================================================
valid         1      the slot holds a uop, valid slots are contiguous from slot 0
op            5      class of the uop (``wd_op_e``), section 4.1
branch        1      the uop takes a checkpoint (``ckpt_id``)
ckpt_id       5      checkpoint the branch writes (0 to 23), free among live
                     checkpoints
rd rs1 rs2    5      integer register numbers (rd of an FP load is ignored)
imm           32     sign-extended immediate: the I or S immediate, or the U
                     immediate already shifted (lui, auipc), zero for AMO, LR and SC
pc            64     the uop's PC
rob_tag       8      ROB tag, unique among uncommitted uops
size          2      access size of a memory uop (``wd_size_e``)
mem_unsigned  1      zero-extend the loaded value
fp            1      FP load or store: rd or the store data is an FP register
amo_op        4      AMO function (``wd_amo_e``)
aq rl         1      ordering bits of an AMO, LR or SC (section 6.1)
============  =====  ==============================================================

``lsu_core_dec_ready_d`` is low when the group's loads do not fit in the load
queue or its store-queue uops (stores, AMOs, LR, SC, fences) do not fit in the
store queue. It may depend on the presented group. Both queues are allocated
in order in cycle D, and ``lsu_core_alloc_d`` gives each load its LQ index and
each store-queue uop its SQ index. A group is never split. Ready is also low
in a cycle with a recovery or a full flush, because a group presented then is
on the squashed path.

A load-queue entry is freed in the cycle its load commits, and a group
presented in the next cycle can be given it. A store-queue entry stays taken
after its uop commits, until the uop leaves the head of the store queue (a
store leaves it by moving into the commit buffer).

Immediates of addi, loads and stores are sign-extended from bit 11. Every uop
whose destination is not an integer register carries rd zero, except FP loads,
which carry ``fp``.

3.2 Elimination and claim
-------------------------

The block reports eliminations and claims on the two ports below.

====================  ===  ==========  ========  ===========================================================
Signal                Dir  Type        Width     Meaning
====================  ===  ==========  ========  ===========================================================
lsu_core_elim_t2[4]   out  wd_elim_t   4 x 78    cycle D+2: result of a trackable ALU uop whose result is known
lsu_core_claim_d4[4]  out  wd_claim_t  4 x 16    cycle D+4: for each load of the group, whether the LSU owns it
====================  ===  ==========  ========  ===========================================================

An eliminated uop is written by the core with the given value and is never
executed. No uop is eliminated while ``CTRL.ELIM_EN`` is clear, and a uop
whose rd is x0 is never eliminated. An elimination or claim that names a uop
squashed in the same cycle is ignored by the core. In the reduced tracking
build a trackable uop (section 4.1) whose rd is not tracked may still be
eliminated when its result is known. A claimed load is never scheduled by the
core, and its result arrives on a result port. An unclaimed load is issued by
the core on a load issue port.

3.3 Issue
---------

The core issues unclaimed loads and every store-queue uop with an address on
the ports below.

========================  ===  =============  ========  ====================================
Signal                    Dir  Type           Width     Meaning
========================  ===  =============  ========  ====================================
core_lsu_ld_issue[2]      in   wd_ld_issue_t  2 x 103   LQ index, base value, immediate
lsu_core_ld_issue_ready   out  logic[2]       2 x 1     load port accepts
core_lsu_st_issue         in   wd_st_issue_t  167       SQ index, base, immediate, data
lsu_core_st_issue_ready   out  logic          1         store port accepts
========================  ===  =============  ========  ====================================

The store port carries every store-queue uop that has an address (stores,
AMOs, LR, SC), each once, with rs2 data (zero for LR). Fences are never issued.
A uop is issued no earlier than its dispatch at D+6.
The store port's ready is low while the completion of an AMO, LR, SC or
non-cacheable store waits for the ``lsu_core_st_done`` port. The waiting
completion takes the port within five cycles, and a store still waiting for
its walk completes after it.
A load port's ready is low in a cycle in which the load queue reissues a
waiting load on that pipe. The core may drop an issue valid, without a
transfer, for a uop squashed in that cycle. A uop that is offered and
accepted in the cycle it is squashed is discarded with the rest of the
squashed path.

3.4 Results and store completion
--------------------------------

Load results and store completions leave on the ports below.

========================  ===  ============  ========  =====================================
Signal                    Dir  Type          Width     Meaning
========================  ===  ============  ========  =====================================
lsu_core_result[0:1]      out  wd_result_t   2 x 148   early result ports
lsu_core_result[2:3]      out  wd_result_t   2 x 148   back-end result ports
lsu_core_st_done          out  wd_st_done_t  149       store completion, AMO, LR and SC data
========================  ===  ============  ========  =====================================

Result ports 0 and 1 carry early stack-cache hits only, port p in D+6 for the
load that read stack-cache port p in D+4. Ports 2 and 3 carry every other
result, in I+4 for a hit of an issued load. Port 2 + p carries the results
that leave back-end pipe p. Every load gets exactly one result: data, or an exception with cause and tval.
32-bit FP loads are NaN-boxed.
Every store-queue uop gets exactly one store completion, no earlier than the
cycle after its issue transfer (a fence has none), and the core commits it
only after that completion. A fence completes when
it is the oldest entry of the store queue and the commit buffer is empty, and
the core commits a fence only after its completion, so a younger load that
performed early is replayed by a snoop until it commits.
AMOs, LR and SC return their rd value in ``data`` with ``has_data`` set (SC
returns 0 on success and 1 on failure). A store to non-cacheable memory that is
not naturally aligned, and an AMO or SC to non-cacheable memory, raise a store
access fault, and an LR to non-cacheable memory a load access fault. A load
from non-cacheable memory that is not naturally aligned raises a load access
fault, whether it stays inside a line or crosses one, because device memory is
read only by single, naturally aligned accesses. Results have no ready. A result
or store completion is never given for a uop in or after the cycle in which it
is squashed. A store-queue uop commits no earlier than the cycle after its
completion.

3.5 Writeback, commit, recovery and flush
-----------------------------------------

The core reports execution, commit and squashes on the ports below, and the
block asks for replays on ``lsu_core_replay``.

=====================  ===  ============  ========  ============================================================
Signal                 Dir  Type          Width     Meaning
=====================  ===  ============  ========  ============================================================
core_lsu_wb[4]         in   wd_learn_t    4 x 78    integer-pipe results (ROB tag, rd, value) for learning
core_lsu_commit        in   wd_commit_t   15        loads and store-queue uops committed this cycle, oldest tag
core_lsu_recover       in   wd_recover_t  14        branch recovery: checkpoint id and branch ROB tag
core_lsu_flush         in   wd_flush_t    257       full flush with the architectural sp, s0, gp and tp
lsu_core_replay        out  wd_replay_t   9         request to flush from a load's ROB tag, load included
=====================  ===  ============  ========  ============================================================

``core_lsu_commit`` counts loads (``ld_count``) and store-queue uops
(``st_count``, fences included) committed in the cycle, in order, and gives the
ROB tag of the oldest uop still uncommitted after those commits. The report
of cycle t names only uops accepted before cycle t. The core
commits at most four uops a cycle, so the two counts add up to at most 4. A
uop other than a store-queue uop can complete and commit in one cycle, and a
recovering branch can commit in its own recovery cycle, so ages inside the
block are taken relative to the tag given in the previous cycle, which names
the oldest uop at the start of the cycle. A
recovery squashes every uop younger than the branch. A full flush
squashes every uncommitted uop and is raised only when the flushing uop is the
oldest uncommitted one. At most 4 loads are committed in a cycle. The core
flushes every younger uop after a privilege
change, after a write to satp, SUM, MXR or MPRV, and when an sfence.vma
completes. The core never presents a writeback of a squashed uop in the
recovery or flush cycle or later. The writeback of a uop is presented no later
than the cycle in which that uop commits, because its ROB tag can be given to
a new uop after the commit. A writeback in the commit cycle is learned like
any other. A recovery arrives no earlier than D+7 of the
branch. Commits in a flush cycle are applied before the flush. A load can
commit in the cycle its result leaves, and a flush in that cycle keeps that
result and cancels the results of the loads it squashes.

A performed, uncommitted load owes a replay when one of these events meets it
in the load queue: a snoop invalidation of a line it read, an eviction of such
a line, or the resolution of an older store that overlaps it (back-end loads
only). The load queue sees a snoop invalidation after the snoop is accepted and
at least one cycle before its answer is offered, and an eviction at least one
cycle before its PutM or eviction notice is offered. An event seen in cycle c
marks every load it meets, however many, and the mark stays with the load
until the load is squashed, except as given below for a claimed load whose
read returns no data. A store resolution sets its marks in c. A snoop
invalidation or an eviction sets them in c+1 and still meets every load that
performed in c, including a load claimed in c. A load in E3 or E4 in cycle c
is marked if it performs.

A load performs when a read returns its data. A claimed load counts as
performed from its claim at D+4, because its stack-cache read may be in that
cycle. A read that returns no data (a miss, a bank conflict, or no free MSHR)
leaves the load not performed, and a mark it took since the claim is dropped in
the cycle of that read's answer. A mark shown in or before the cycle of that
answer stands, and the core replays the load as for any shown load. Otherwise
the load owes nothing to
events while it waits, and its reissue reads the line after them. Without this
rule every invalidation of the line during the miss would replay a claimed
load, and the load, claimed again after the replay, could miss again each time.
The second part of a line-crossing load keeps the state its first part left.

``lsu_core_replay`` shows, in every cycle, the oldest marked load that the core
does not commit in that cycle. A load committed in cycle t is therefore never
shown in t, and the next oldest marked load is shown in its place. The port is
driven from flops and from ``core_lsu_commit.ld_count`` of the same cycle. A
load met by a store resolution seen in cycle c is shown from c+1, and a load
met by a snoop invalidation or an eviction seen in c is shown from c+2. A load
that was in E3 in c is shown from c+2 in both cases, because its result leaves
then. It stays shown until it is squashed, unless an older marked load is
shown. The core keeps two rules:

1. It commits no load in cycle t+1 that is the load shown in cycle t or is
   younger than it.
2. It flushes from the shown load, load included, before that load can
   commit.

With these rules a load that owes a replay is never committed with the data
it has. A store resolution seen in cycle c is ordered after the commits of
cycles c and c+1, and a snoop invalidation or an eviction seen in c after the
commits of cycles c, c+1 and c+2. A load the core commits in one of those
cycles keeps its data and owes nothing, and a load still uncommitted after
them is committed only after a flush from it or from an older load. A load
that performed before a snoop invalidation was accepted and that the core has
not committed by the end of the cycle after the one in which the snoop answer
is first offered is always replayed. The same holds for a load of an evicted
line and the PutM or eviction notice of that line. The snoop answer and the
notice are not held back for the replay. A line given up in cycle o comes back
to this cache only through a fill after o, so no load reads data written after
the answer before the end of o+1, and a load committed in o+1 with its old data
keeps load-load order. In the cycle a recovery or flush squashes the shown
load the replay may still be shown, and the core ignores it, as it ignores a
replay younger than one it is already handling.

3.6 Ordered start
-----------------

AMOs, LR, SC and non-cacheable loads and stores have side effects that must
not be repeated, so they start only after a handshake.

=====================  ===  ==============  ========  ===========================================
Signal                 Dir  Type            Width     Meaning
=====================  ===  ==============  ========  ===========================================
lsu_core_start_req     out  wd_start_req_t  9         the uop with this ROB tag asks to start
core_lsu_start_grant   in   logic           1         one-cycle grant of the pending request
=====================  ===  ==============  ========  ===========================================

The LSU raises the request only for the oldest uncommitted uop and holds it
until the grant or until the uop is squashed. The request rises no earlier
than the cycle after the commit report that first names the uop as the oldest,
and not at all when the uop is squashed in that report's cycle (a branch that
commits in its own recovery cycle, for example). A recovery therefore never
meets a raised request of its own squashed uop, and only a full flush can
squash a uop whose request is up. The request is low in the cycle of that
flush. The core never raises a flush in the cycle of a grant, and an interrupt
that arrives in that cycle waits like one that arrives later. From the grant
cycle on, the core takes no interrupt and no flush, and the LSU requests no
replay of that uop, until the uop has returned its result or its exception
and committed. A core that takes an interrupt while a request waits flushes
instead of granting. An AMO, LR or SC that faults on its address or its
translation completes with its exception and raises no start request.

3.7 System and registers
------------------------

The system state, TLB maintenance and register access use the ports below.

======================  ===  ============  ========  ==========================================================
Signal                  Dir  Type          Width     Meaning
======================  ===  ============  ========  ==========================================================
core_lsu_sys            in   wd_sys_t      68        effective data privilege, satp, SUM, MXR
core_lsu_sfence         in   wd_sfence_t   84        sfence.vma or satp write, held until done
lsu_core_sfence_done    out  logic         1         one-cycle completion of the request
core_lsu_reg_req        in   wd_reg_req_t  74        register read or write
lsu_core_reg_rsp        out  wd_reg_rsp_t  65        read data, the cycle after a read
lsu_core_buserr_irq     out  logic         1         bus-error interrupt, level
======================  ===  ============  ========  ==========================================================

The core raises ``core_lsu_sfence`` when the sfence.vma or the satp write is
the oldest uncommitted uop, with the new satp already on ``core_lsu_sys``, and
lowers it in the cycle after ``lsu_core_sfence_done``.
Before done, the LSU waits until every older store has left the store queue
and the commit buffer and has been written to a cache, flushes the matching
entries of the DTLB and the micro-TLB, and advances the TLB generation. A walk
that started before the flush is not installed. Early issue and early store
resolution are held off from the decode of an ``OP_TLBSYS`` uop until done, or
until that uop is squashed. The hold-off is a state in time and holds off
every load and store, older or younger than the uop. Its bounds for one uop,
with S its decode cycle and E the first cycle after S with a done or with a
recovery or flush that squashes the uop, are listed below.

=========================================  ========================================
Claim decided at D+4                       Outcome
=========================================  ========================================
in S or earlier                            not held off
from S+1 to E                              held off, counted in DROP_HOLDOFF
after E                                    not held off
=========================================  ========================================

A claim is held off when it falls inside the bounds of any ``OP_TLBSYS`` uop.
An early store resolution (section 5.2) is held off when its D+3 falls within
the same bounds.
The loads of the uop's own decode group, in older and younger slots alike,
are decided at S+4, so each of them is held off unless E comes before S+4.
A done ends the hold-off of every ``OP_TLBSYS`` uop decoded before it, the
younger ones that wait behind the completed uop included. Because the core
flushes every younger uop when the request completes (section 3.5), a load
decided after a done is either squashed by that flush or decoded after it.

Accesses are translated when ``satp`` selects Sv39 or Sv48 and the effective
privilege is U or S. In Bare mode, and with effective privilege M, the
physical address is the virtual address and no walk is requested. Such an
access whose address bits 63:44 are not all zero lies outside the physical
address space and raises an access fault. ``satp.MODE`` is a WARL field that
the core holds at Bare, Sv39 or Sv48, so no other mode is ever presented on
``core_lsu_sys``.

``core_lsu_sys`` changes only in the cycle of a full flush, except for a satp
write, which presents the new satp with its ``core_lsu_sfence`` request. A
write of the privilege, SUM, MXR or MPRV shows its new value in the cycle of
the flush that follows it (the uop's commit cycle, section 3.5). That flush
squashes every uop decoded with the old value, so each access the block
translates afterwards belongs to a uop decoded with the new value in place.

3.8 Page walk
-------------

DTLB misses are walked through the ports below.

==================  ===  ============  ========  ====================================================
Signal              Dir  Type          Width     Meaning
==================  ===  ============  ========  ====================================================
lsu_ptw_req         out  wd_ptw_req_t  53        walk request: VPN and ASID
ptw_lsu_req_ready   in   logic         1         walker accepts
ptw_lsu_rsp         in   wd_ptw_rsp_t  69        leaf PTE and level, or page or access fault
==================  ===  ============  ========  ====================================================

At most one walk is outstanding, and the walker gives exactly one response for
each request it accepts, at the earliest in the cycle after it accepts the
request. A walk starts in the cycle its miss is picked, before its request is
offered. A walk is never cancelled. When the load that needed
it is squashed, or the DTLB is flushed while it is in flight, the response is
still taken. The walk of a squashed load installs its entry as for a live
load. A walk that meets a DTLB flush, a satp write or a change of privilege
after its start cycle, up to the cycle of its response, installs nothing. The walker reads memory through its own path,
so it never sees the store queue or the commit buffer, and section 3.7 makes the
sfence.vma wait for both.

3.9 L2 channels
---------------

The L2 port has five valid/ready channels, shown below.

=====================  ===  ============  ========  =====================================================
Signal                 Dir  Type          Width     Meaning
=====================  ===  ============  ========  =====================================================
lsu_l2_req             out  wd_l2_req_t   119       GetS, GetM (S hint), non-cacheable read and write
l2_lsu_req_ready       in   logic         1         the L2 takes the request
l2_lsu_snp             in   wd_l2_snp_t   40        invalidate or downgrade to S
lsu_l2_snp_ready       out  logic         1         the L1 takes the snoop (section 7)
lsu_l2_srsp            out  wd_l2_srsp_t  304       snoop ack (with data if M), PutM, clean eviction
l2_lsu_srsp_ready      in   logic         1         the L2 takes the beat
l2_lsu_rsp             in   wd_l2_rsp_t   268       grant S, E or M, eviction ack, NC data or ack
lsu_l2_rsp_ready       out  logic         1         high whenever not in reset
lsu_l2_ack             out  wd_l2_ack_t   6         grant acknowledgement
l2_lsu_ack_ready       in   logic         1         the L2 takes the acknowledgement
=====================  ===  ============  ========  =====================================================

A line moves as two 256-bit beats, beat 0 holding bytes 0 to 31. Non-cacheable
data, in either direction, is right-aligned in bits 63:0 of a single beat.
A grant with ``error`` set installs nothing and is not acknowledged. Requests
carry an identifier (the MSHR index, or for evictions the writeback-buffer
index) that the L2 returns in the matching response. The rules of the protocol
are in section 7.

3.10 Port fields
----------------

Every port struct is a packed struct of ``wd_pkg`` whose first field is the
most significant. Where a struct has a ``valid`` field, its other fields carry
no meaning while ``valid`` is low. The Class column gives the class of each
field (section 3), and a payload field qualified by another field names it.
Of the plain outputs, the five readies are of class ready, and
``lsu_core_sfence_done`` and ``lsu_core_buserr_irq`` are of class valid. The
fields of the decode, claim and issue structs are listed below.

=============  ============  =====  =======================  ==========================================================
Struct         Field         Width  Class                    Meaning
=============  ============  =====  =======================  ==========================================================
wd_alloc_t     ld_valid      1      level                    the slot holds a load and ``lq_idx`` is its LQ entry
wd_alloc_t     lq_idx        6      payload of ld_valid      LQ index
wd_alloc_t     st_valid      1      level                    the slot holds a store-queue uop and ``sq_idx`` is its entry
wd_alloc_t     sq_idx        6      payload of st_valid      SQ index (0 to 47)
wd_elim_t      valid         1      valid                    the uop is eliminated
wd_elim_t      rob_tag       8      payload                  ROB tag of the eliminated uop
wd_elim_t      rd            5      payload                  its destination register
wd_elim_t      value         64     payload                  its result, written to rd by the core
wd_claim_t     valid         1      valid                    a claim decision for one load decoded at D-4
wd_claim_t     claimed       1      payload                  the LSU owns the load and returns its result
wd_claim_t     lq_idx        6      payload                  LQ index of the load
wd_claim_t     rob_tag       8      payload                  ROB tag of the load
wd_ld_issue_t  valid         1      valid                    a load is offered on this pipe
wd_ld_issue_t  lq_idx        6      payload                  LQ index given at allocation
wd_ld_issue_t  base          64     payload                  value of rs1
wd_ld_issue_t  imm           32     payload                  sign-extended immediate, added to ``base``
wd_st_issue_t  valid         1      valid                    a store-queue uop with an address is offered
wd_st_issue_t  sq_idx        6      payload                  SQ index given at allocation
wd_st_issue_t  base          64     payload                  value of rs1
wd_st_issue_t  imm           32     payload                  sign-extended immediate (zero for AMO, LR and SC)
wd_st_issue_t  data          64     payload                  rs2 value, or the FP source of an FP store, zero for LR
=============  ============  =====  =======================  ==========================================================

The claim port gives exactly one decision for every load of the group accepted
at D that is not squashed by D+4. The decisions may sit in any of the four
entries, and the core matches them by ROB tag. The fields of the result,
writeback, commit and kill structs are listed below.

===============  ============  =====  =======================  ========================================================
Struct           Field         Width  Class                    Meaning
===============  ============  =====  =======================  ========================================================
wd_result_t      valid         1      valid                    a load result
wd_result_t      rob_tag       8      payload                  ROB tag of the load
wd_result_t      lq_idx        6      payload                  LQ index of the load
wd_result_t      data          64     payload                  loaded value, extended by ``size`` and ``mem_unsigned``
wd_result_t      exc           1      payload                  the load raised an exception and ``data`` is not written
wd_result_t      cause         4      payload                  exception code, table below
wd_result_t      tval          64     payload                  virtual address of the access (base plus immediate),
                                                               or of its faulting part (section 8)
wd_st_done_t     valid         1      valid                    a store-queue uop completes
wd_st_done_t     rob_tag       8      payload                  ROB tag of the uop
wd_st_done_t     sq_idx        6      payload                  SQ index of the uop
wd_st_done_t     has_data      1      payload                  ``data`` is an rd value (AMO, LR, SC)
wd_st_done_t     data          64     payload                  rd value
wd_st_done_t     exc           1      payload                  the uop raised an exception
wd_st_done_t     cause         4      payload                  exception code
wd_st_done_t     tval          64     payload                  virtual address of the access, or of its faulting part
                                                               (section 8)
wd_learn_t       valid         1      valid                    an integer result is written back
wd_learn_t       rob_tag       8      payload                  ROB tag of the producer
wd_learn_t       rd            5      payload                  destination register
wd_learn_t       value         64     payload                  result
wd_commit_t      ld_count      3      valid                    loads committed this cycle (0 to 4)
wd_commit_t      st_count      3      valid                    store-queue uops committed this cycle, fences included (0 to 4)
wd_commit_t      oldest_valid  1      level                    an uncommitted uop remains after this cycle's commits
wd_commit_t      oldest_tag    8      payload of oldest_valid  ROB tag of that uop
wd_recover_t     valid         1      valid                    a branch recovery
wd_recover_t     ckpt_id       5      payload                  checkpoint of the mispredicted branch (0 to 23)
wd_recover_t     rob_tag       8      payload                  ROB tag of the branch, which survives
wd_flush_t       valid         1      valid                    a full flush
wd_flush_t       sp s0 gp tp   64     payload                  architectural values of the four bases after the flush
wd_replay_t      valid         1      valid                    a load owes a replay
wd_replay_t      rob_tag       8      payload                  ROB tag of the oldest such load (section 3.5)
wd_start_req_t   valid         1      valid                    the uop asks for an ordered start
wd_start_req_t   rob_tag       8      payload                  its ROB tag
===============  ============  =====  =======================  ========================================================

The fields of the system, register and page-walk structs are listed below.

===============  ============  =====  =======================  ========================================================
Struct           Field         Width  Class                    Meaning
===============  ============  =====  =======================  ========================================================
wd_sys_t         priv          2      level                    effective privilege of data accesses, MPRV applied,
                                                               U, S or M only
wd_sys_t         satp          64     level                    current satp (mode, ASID, root PPN)
wd_sys_t         sum mxr       1      level                    mstatus.SUM and mstatus.MXR
wd_sfence_t      valid         1      valid                    an sfence.vma or satp write waits for completion
wd_sfence_t      satp_write    1      payload                  a satp write, which flushes every entry
wd_sfence_t      addr_valid    1      payload                  rs1 is not x0, so only ``vaddr`` is flushed
wd_sfence_t      vaddr         64     payload of addr_valid    virtual address to flush
wd_sfence_t      asid_valid    1      payload                  rs2 is not x0, so only ``asid`` is flushed (global
                                                               entries are kept)
wd_sfence_t      asid          16     payload of asid_valid    address space to flush
wd_reg_req_t     valid         1      valid                    a register access
wd_reg_req_t     write         1      payload                  write, otherwise read
wd_reg_req_t     addr          8      payload                  byte offset of the register (section 9)
wd_reg_req_t     wdata         64     payload                  write data
wd_reg_rsp_t     valid         1      valid                    read data, the cycle after a read
wd_reg_rsp_t     rdata         64     payload                  register value
wd_ptw_req_t     valid         1      valid                    a walk is requested
wd_ptw_req_t     vpn           36     payload                  virtual page number (VA bits 47:12)
wd_ptw_req_t     asid          16     payload                  ASID of the walk
wd_ptw_rsp_t     valid         1      valid                    the walk is finished, one cycle per walk
wd_ptw_rsp_t     pte           64     payload                  leaf PTE
wd_ptw_rsp_t     level         2      payload                  page size of the leaf, table below
wd_ptw_rsp_t     page_fault    1      payload                  the walk ended in a page fault, ``pte`` is ignored
wd_ptw_rsp_t     access_fault  1      payload                  the walk's memory access failed, ``pte`` is ignored
===============  ============  =====  =======================  ========================================================

The fields of the L2 channel structs are listed below. Requests outstanding at
the L2 at one time never share an identifier. Evictions number theirs
separately, and the L2 tells an eviction acknowledgement apart by its code.

===============  ============  =====  =======================  ========================================================
Struct           Field         Width  Class                    Meaning
===============  ============  =====  =======================  ========================================================
wd_l2_req_t      valid         1      valid                    a request is offered
wd_l2_req_t      op            2      payload                  request code, table below
wd_l2_req_t      shared_hint   1      payload                  GetM only, section 7
wd_l2_req_t      addr          44     payload                  physical address; bits 43:6 name the line of a GetS or
                                                               GetM, and a non-cacheable access is naturally aligned
wd_l2_req_t      id            5      payload                  identifier returned in the response
wd_l2_req_t      size          2      payload                  non-cacheable access size
wd_l2_req_t      wdata         64     payload                  non-cacheable write data, right-aligned
wd_l2_snp_t      valid         1      valid                    a snoop is offered
wd_l2_snp_t      op            1      payload                  0 invalidate, 1 downgrade to S
wd_l2_snp_t      line          38     payload                  line address (PA bits 43:6)
wd_l2_srsp_t     valid         1      valid                    a snoop answer or eviction beat is offered
wd_l2_srsp_t     op            2      payload                  answer code, table below
wd_l2_srsp_t     line          38     payload                  line address
wd_l2_srsp_t     id            5      payload                  writeback-buffer index of a PutM or eviction notice,
                                                               no meaning in a snoop acknowledgement
wd_l2_srsp_t     beat          1      payload                  beat number of a two-beat message, 0 otherwise
wd_l2_srsp_t     last          1      payload                  last beat of the message
wd_l2_srsp_t     data          256    payload                  line data of the beat
wd_l2_rsp_t      valid         1      valid                    a response beat is offered
wd_l2_rsp_t      op            3      payload                  response code, table below
wd_l2_rsp_t      id            5      payload                  identifier of the request or eviction answered
wd_l2_rsp_t      beat          1      payload                  beat number of a grant, 0 otherwise
wd_l2_rsp_t      last          1      payload                  last beat of the response
wd_l2_rsp_t      error         1      payload                  the request failed, set on both beats of a grant
wd_l2_rsp_t      data          256    payload                  line data, or non-cacheable read data in bits 63:0
wd_l2_ack_t      valid         1      valid                    a grant acknowledgement is offered
wd_l2_ack_t      id            5      payload                  identifier of the acknowledged grant
===============  ============  =====  =======================  ========================================================

Grants, snoop acknowledgements with data and PutM messages have two beats,
beat 0 first and ``last`` set on beat 1. Every other message has one beat with
``last`` set. The encodings of the enumerated fields are listed below.

=================  ===============================================================
Type               Values
=================  ===============================================================
wd_op_e            OP_NONE 0, OP_ADDI 1, OP_LUI 2, OP_AUIPC 3, OP_ADD 4, OP_SUB 5,
                   OP_OR 6, OP_XOR 7, OP_AND 8, OP_OTHER 9, OP_LOAD 10,
                   OP_STORE 11, OP_AMO 12, OP_LR 13, OP_SC 14, OP_FENCE 15,
                   OP_TLBSYS 16
wd_size_e          SIZE_B 0, SIZE_H 1, SIZE_W 2, SIZE_D 3
wd_amo_e           AMO_SWAP 0, AMO_ADD 1, AMO_XOR 2, AMO_AND 3, AMO_OR 4, AMO_MIN 5,
                   AMO_MAX 6, AMO_MINU 7, AMO_MAXU 8
wd_exc_e           load misaligned 4, load access 5, store misaligned 6, store
                   access 7, load page 13, store page 15
wd_priv_e          PRIV_U 0, PRIV_S 1, PRIV_M 3
wd_pg_e            PG_4K 0, PG_2M 1, PG_1G 2, PG_512G 3
wd_l2_req_op_e     L2_GETS 0, L2_GETM 1, L2_NC_RD 2, L2_NC_WR 3
wd_l2_snp_op_e     SNP_INV 0, SNP_DOWN 1
wd_l2_srsp_op_e    SRSP_ACK 0, SRSP_ACK_DATA 1, SRSP_PUTM 2, SRSP_EVICT 3
wd_l2_rsp_op_e     RSP_GRANT_S 0, RSP_GRANT_E 1, RSP_GRANT_M 2, RSP_EVICT_ACK 3,
                   RSP_NC_DATA 4, RSP_NC_ACK 5
=================  ===============================================================

4. Uop classes and tracking
===========================

4.1 Classes
-----------

The core maps every uop to one class. The tracker acts on the classes as
follows.

=========  ==============================================  ======================================
Class      Uops                                            Tracker effect on rd
=========  ==============================================  ======================================
OP_ADDI    addi, mv, li, c.addi16sp and alike              KNOWN source gives KNOWN v+imm
OP_LUI     lui                                             KNOWN imm
OP_AUIPC   auipc, and the link of jal and jalr             KNOWN pc+imm (imm is 2 or 4 for links)
OP_ADD     add                                             idiom or own tag
OP_SUB     sub                                             idiom or own tag
OP_OR      or                                              idiom or own tag
OP_XOR     xor                                             idiom or own tag
OP_AND     and                                             zero with x0, else own tag
OP_OTHER   any other uop that writes an integer rd          PENDING(own tag, 0)
OP_LOAD    loads (FP loads with ``fp``)                    PENDING(own tag, 0), not for FP
OP_STORE   stores                                          none
OP_AMO     AMOs                                            PENDING(own tag, 0)
OP_LR      lr.w, lr.d                                      PENDING(own tag, 0)
OP_SC      sc.w, sc.d                                      PENDING(own tag, 0)
OP_FENCE   fence                                           none
OP_TLBSYS  sfence.vma, any write to satp                   PENDING(own tag, 0) if rd is not x0,
                                                           and starts the hold-off
OP_NONE    anything else                                   none
=========  ==============================================  ======================================

The x0 idioms are add, or, xor and sub with x0 as rs2 (copy of rs1), add and
or with x0 as rs1 (copy of rs2), and and with x0 (zero). A copy follows the
state of its source exactly like addi with immediate zero.

A jal or jalr with a link register is one OP_AUIPC uop, with ``branch`` set
for jalr. Its elimination gives only the link value. The core still executes
the jump, and a jalr still takes its checkpoint and may recover to it. That
checkpoint holds the state after the link is written, so the link register is
KNOWN after the recovery.

4.2 Register states
-------------------

Each register is KNOWN (value), PENDING (ROB tag of the last untrackable
producer and a 64-bit delta) or UNKNOWN. x0 is always KNOWN zero. The rules are
applied in program order within a group.

=========================  =============================================================
Event                      Result
=========================  =============================================================
copy or addi of KNOWN v    rd KNOWN v+imm, and the uop is eliminated at D+2
copy or addi of PENDING    rd PENDING(t, d+imm)
copy or addi of UNKNOWN    rd PENDING(own tag, 0), so its own writeback teaches rd
lui, auipc                 rd KNOWN, and the uop is eliminated at D+2
and with x0                rd KNOWN zero, and the uop is eliminated at D+2
other write of rd          rd PENDING(own tag, 0)
learn (t, v)               every register PENDING(t, d) becomes KNOWN v+d
full flush                 sp, s0, gp, tp KNOWN from the flush; others UNKNOWN
recovery                   section 4.3
=========================  =============================================================

A learn comes from a core writeback port, an LSU result port or the store
completion port, and is matched against the pending tag of every register, not
only its own rd. A register that copied a pending register therefore becomes
KNOWN when the common producer writes back. With ``TRACK_ALL_GPRS`` off only sp
and s0 leave UNKNOWN.

A memory uop whose base is KNOWN has its address formed in T2 and is resolved
early. The early address unit translates it in D+3 and decides the claim in
D+4 (section 5.2).

4.3 Checkpoints and recovery
----------------------------

A branch in slot k takes a checkpoint of the state after slots 0 to k. Up to
four are taken a cycle, and 24 may be live. Recovery to a checkpoint completes
in the recovery cycle: a register written since the checkpoint returns to its
checkpointed state if it is sp, s0, gp or tp and becomes UNKNOWN otherwise.
Registers not written since keep their current state. A base that was PENDING
on a producer that wrote back before the recovery becomes KNOWN with the
written value plus its delta. The new state is visible to the first group
accepted after the recovery. Learns from uops older than the branch that
arrive in or after the recovery cycle apply to the restored state.

A result or store completion that leaves in cycle L is a learn presented in
L, and a learn presented in cycle L is applied in L+1. A group whose T2 is in L+1 or
later sees it, and a checkpoint written in L+1 or later holds it. A uop
executes no earlier than its dispatch at D+6, so its own writeback never
meets its own T2.

4.4 Soundness
-------------

The tracker is correct with respect to an in-order shadow register file. The
shadow takes the uops in program order at T2 and gives each one a result. A
uop of class OP_ADDI, OP_LUI or OP_AUIPC, or an x0 idiom, is computed from the
shadow values of its sources. Any other uop that writes an integer rd takes
the value delivered for it on a writeback, result or store-completion port,
and has no shadow value until then. A recovery returns the shadow to its state
after the branch, and a full flush sets sp, s0, gp and tp to the flush values
and leaves every other register without a value. A value delivered for a
squashed uop is never taken.

The tracker is sound when, in every cycle, both of the following hold:

1. A register that is KNOWN equals its shadow register, where the shadow has a
   value.
2. An elimination result equals the shadow result of its uop.

A delivered load value enters the shadow as it is, including stale data from a
load that passed an older overlapping store. The tracker learns that value and
may eliminate younger uops with it, and the replay that follows squashes the
load and every younger uop, so no such value commits. The core must compute
every uop it executes from the values delivered for its sources, because a
copy learns its value from the producer of its source and not from its own
writeback.

5. Timing
=========

5.1 Decode path
---------------

The events of one decode group are shown below.

=========  ==================================================================
Cycle      Event
=========  ==================================================================
D          group accepted, LQ and SQ allocated, allocation returned
D+1 (T1)   in-group chains and prefix sums formed
D+2 (T2)   values and addresses formed, elimination results driven,
           checkpoints written
D+3        micro-TLB lookup, stack-cache port pick
D+4        disambiguation, stack-cache read (tags and data), claim driven
D+5        stack-cache answer, hit or miss
D+6        early stack-cache hit data on an early result port
D+7        earliest recovery to a checkpoint taken at D+2
=========  ==================================================================

An early load that hits the stack cache and meets no port conflict returns its
data in D+6. A claimed load that waited in the EIQ, missed or conflicted
returns later on any result port.

5.2 Claim conditions
--------------------

A load with an early address is claimed at D+4 when every condition below
holds, and is otherwise dropped and left to the core. The conditions are
checked in the order of the table, and the first one that fails gives the
counter of the drop (section 9).

===  ============================================================  ===============
No.  Condition                                                     Drop counter
===  ============================================================  ===============
1    early issue is enabled (``CTRL.EARLY_EN``)                    DROP_DISABLED
2    early issue is not held off (section 3.7)                     DROP_HOLDOFF
3    the access crosses neither a line nor a page                  DROP_CROSS
4    the micro-TLB hits                                            DROP_UTLB_MISS
5    the translation has no fault                                  DROP_FAULT
6    the physical address is cacheable (bit 43 clear)              DROP_NONCACHE
7    every older store in flight has a resolved address (FED       DROP_UNRESOLVED
     builds), or no store is in flight (FED-off builds)
8    no older resolved store and no commit-buffer entry overlaps   DROP_OVERLAP
     the load
9    the disambiguator has not overflowed                          DROP_OVERFLOW
10   a stack-cache port or an EIQ entry is free                    DROP_EIQ_FULL
===  ============================================================  ===============

In FED builds a store in conditions 7 and 8 is a store, an AMO or an SC, and
an LR counts as a load. It need not be resolved and never overlaps a load, so
a younger load of the word of an LR in flight is claimed when the other
conditions hold, and reads before the LR performs. The LR writes no byte, and
a snoop invalidation of the line before the load commits replays the load
(section 3.5).

A store is resolved once its physical address is known. That is at D+3 when
its address is formed at T2, its micro-TLB lookup hits without a fault, it
crosses no page and it is not held off (section 3.7), and otherwise when the
store pipe translates it without a fault. A store whose address or
translation faults in the store pipe stays unresolved until it is squashed.

FED-off builds compare no addresses, so in condition 7 every store-queue uop
with an address counts as a store in flight, an LR included. A load dropped
there counts in DROP_UNRESOLVED, whether or not the address of the uop in
flight is known. Conditions 8 and 9 are not checked, so DROP_OVERLAP and
DROP_OVERFLOW stay zero.

The micro-TLB keeps every translation it takes from the DTLB, including one
whose permissions fault the access and one of non-cacheable memory. A load to
such a page counts in DROP_FAULT or DROP_NONCACHE once the page is in the
micro-TLB, and in DROP_UTLB_MISS before. A walk that ends in a page fault or
an access fault installs nothing. In Bare mode and with effective privilege M
condition 4 always holds, and an address outside the physical address space
fails condition 5. A non-canonical address fails condition 5.

The disambiguator has 32 entries. A store-queue uop takes one at decode when
one is free and gives it back when it leaves the store queue. An AMO, LR, SC
or fence leaves the store queue no earlier than the cycle after its commit, a
fence only once the commit buffer is empty, and its entry counts as free from
the cycle after it leaves. A store-queue
uop decoded while all 32 are taken gets none, and the disambiguator is
overflowed until every such uop has left the store queue or been squashed.
While at most 32 store-queue uops are in the store queue, it never
overflows. Condition 9 is judged on the state of the disambiguator in the D+4
cycle and not on age. A store-queue uop that gets no entry drops every load
decided from the cycle after its decode until the overflow ends, including
loads older than itself that are decided in that time. A load decided in the
decode cycle of that uop is not dropped by it. Conditions 7 and 8
judge only the stores in the store queue that hold an entry, so a load held
up only by a store without one counts in DROP_OVERFLOW.

5.3 Back-end path
-----------------

A load accepted in cycle I is in E1 (address add) during I, E2 (DTLB lookup,
tag read) during I+1, E3 (tag compare, forwarding search, data read) during
I+2 and E4 (alignment and merge) during I+3. A hit returns its result in I+4 on
a back-end result port. A load that cannot finish (miss, bank conflict, store
data not arrived, DTLB miss, no MSHR free) waits in the load queue and is
reissued by the LSU, which then holds that port's ready low for one cycle.

Each byte of a load takes the youngest older store in the store queue or the
commit buffer that writes it, and the cache supplies the rest. A load that
needs a byte of a store whose data has not arrived waits for it. The data of
an AMO or SC is the value it writes to memory, so a load that overlaps an
older AMO or SC waits until the atomic has completed and then reads what it
left (an SC that fails writes nothing). An LR writes no byte. Misaligned
loads and stores are done in hardware. A load that crosses a line is split and
merged, and a part in another page is translated separately. Misaligned AMO,
LR and SC raise an address-misaligned exception, cause 4 for an LR and 6 for
an AMO or SC.

5.4 Sustained rate
------------------

The block can take two back-end loads, one store and a decode group with two
early loads in one cycle. A group carries at most four uops, so this mix of
five memory uops cannot be offered in every cycle, and the rate is judged
port by port. In every cycle in which the core offers a port under the
conditions below, the block accepts the offer: the issue port's ready is high,
decode ready is high, and every load of the group whose base is KNOWN at T2 is
claimed at D+4. A refusal under these conditions stalls the core and is a
failure of the block. The rate is given for the build with all three options.
Without the disambiguator no load is claimed while a store is in flight, and
without the stack cache early loads share the back-end pipes.

The conditions are the following.

1. The core presents a group only when its loads and store-queue uops fit in
   the queues, counting the entries of uops committed in the same cycle as
   taken (section 3.1).
2. At most 28 store-queue uops are uncommitted. This leaves one group of
   disambiguator entries for committed stores still in the store queue.
3. Every access is to a resident, cacheable line whose translation is in the
   DTLB, and the page of every early load and store is in the micro-TLB.
4. No two accesses of one cycle use one data-cache bank, counting
   commit-buffer writes, and no back-end access is to a stack-cache line.
5. Every store has a base that is KNOWN at T2, and no early load overlaps a
   store in flight.
6. No recovery, flush, snoop, sfence.vma or satp write is in progress.

6. Ordering and meeting points
==============================

6.1 Memory ordering
-------------------

A back-end load may pass older stores whose addresses are unknown. When a
store's address resolves, every younger performed load that overlaps it owes a
replay. A snoop invalidation or an eviction of a line does the same for every
performed, uncommitted load of that line, which gives same-address load-load
ordering. Section 3.5 gives the order in which the replays are shown. An early load never passes an overlapping
older store. A fence takes a store-queue entry, and no store merges across it
in the commit buffer.

AMOs, LR, SC and non-cacheable accesses start only when the uop is the oldest
uncommitted one, every older store has left the store queue and the commit
buffer and has been written to a cache, and the core has granted the start
(section 3.6). AMOs and LR run in the data cache and perform only with the
line in M or E. An LR therefore fetches its line with GetM, and an LR that
merges into a miss whose GetS was already sent waits for that install, asks
for M and performs once the grant of the upgrade is installed. The LR
reservation is kept by physical address in the data cache and covers the
64-byte line of the LR. A later LR replaces it, and an SC succeeds only when
the reservation is set and the SC is to the reserved line. Two virtual lines
that map to one physical line share the reservation, so an SC through either
succeeds after an LR through the other. It is cleared by
an SC to any line, whether it succeeds or fails, by a snoop invalidation of
its line, by an eviction of its line to the L2 and by an atomic whose fill
returns an L2 error (section 7). Migration of
the line between the two caches does not clear it, so an LR/SC loop whose
line is touched by the core's own stack accesses still succeeds. While the
reservation is set, snoops of its line are held for a bounded time (section
7), so that a constrained LR/SC loop makes progress against a second agent.

An AMO, LR or SC that raises an exception on its address or its translation
is not performed. This covers the address-misaligned exception (section 5.3),
the access fault of non-cacheable memory (section 3.4) and of an address
outside the physical address space (section 3.7), and the page faults and
access faults of translation (section 8). Such a uop writes neither memory
nor rd and leaves the reservation as it was, set or clear. A faulting SC
therefore does not clear it, and a faulting LR does not replace it. The uop
does not count as an AMO, LR or SC between the two uops of a constrained pair
(section 7.1). Of the exceptions of an atomic, only an L2 error on its fill
clears the reservation, because that atomic has reached the data cache
(section 7).

Every AMO, LR and SC is ordered as if both ``aq`` and ``rl`` were set, so the
two bits have no further effect at the ports. The ordered start places the
uop after every older load and store. A younger load may still perform
before it, but the load commits after it, and a snoop invalidation or an
eviction of the load's line before that commit replays the load (section
3.5). A younger load therefore commits the value its line held when the AMO,
LR or SC performed, or a later one, as if the load had performed after it.
Younger stores are written to a cache only after they commit.

A misaligned store that crosses a line is written as two parts, each to its
own line, after the store commits. The two writes are not one atomic access,
so a snoop of either line may see that line's part with or without the other
part written. A snoop never sees a part of a store that has not committed.

6.2 Meeting points
------------------

Where two requests meet on one register, address or resource, the outcome is
given below. A row that names no cycle holds whenever the two requests overlap
in time. Where the order is free, either outcome is legal and a test must
accept both.

===========================================  ===========================================================
Meeting                                      Outcome
===========================================  ===========================================================
learn and T2 update of one register          the learn is applied to the state T2 writes: if T2 leaves
                                             the register PENDING on the learn's tag with delta d', it
                                             becomes KNOWN v+d'; if T2 makes it PENDING on another tag
                                             or KNOWN, T2 wins
learn and checkpoint write of one register   the checkpoint captures the learned value
writeback in a recovery cycle                applied to the restored state (it is older than the branch)
writeback in a full-flush cycle              presented only for a uop that commits in that
                                             cycle; the flush state wins and the learn
                                             changes no register
recovery and full flush in one cycle         the flush; the recovery has no further effect
recovery or flush and a decode group in one  decode ready is low and the group is not accepted (section
cycle                                        3.1)
recovery or flush and a group in T1 or T2    the group is squashed, and the core ignores its
                                             eliminations of that cycle (section 3.2)
recoveries in consecutive cycles             each is applied in its own cycle; the second names an older
                                             branch and restores its own checkpoint over the state the
                                             first left
recovery or flush and a claim decision at    the core ignores the decision (section 3.2), and the load
D+4 of a squashed load                       gets no result
LSU result in a recovery or flush cycle      cancelled when its load is squashed
store completion in a recovery or flush      cancelled when its uop is squashed, as no store-queue
cycle                                        uop commits in the cycle of its completion (section 3.4)
two early loads and a back-end load on one   the back-end load takes the port (announced a cycle
stack-cache port                             ahead); early loads take the other port or wait in the EIQ
claimed data-cache load in the EIQ and an    the issued or reissued load takes the pipe, and the
issue or reissue on one load pipe            claimed load waits in the EIQ for a pipe whose E2 is empty
store drain and early read of one line       order free: a claimed load never overlaps a store still
                                             in the store queue or the commit buffer
commit and flush in one cycle                commit first
commit and decode in one cycle               an entry freed by a commit is given to a group from the
                                             next cycle on (section 3.1)
recovery or flush and committed stores       committed stores in the store queue and the commit buffer
                                             are kept and drain; only uncommitted store-queue uops are
                                             removed
store resolution and a younger performed     the load owes a replay (section 3.5); a load in E3 or E4 in
load that overlaps it                        that cycle owes it if it performs
store resolution and a younger load in E1    the load's forwarding search in E3 finds the resolved
or E2 that overlaps it                       store, so the load takes its bytes or waits for its data
                                             (section 5.3)
two loads of one address, the younger one    allowed; a snoop invalidation or an eviction of the line
performed first                              between the two reads replays the younger load, so it
                                             never returns an older value than the older load
                                             (section 6.1)
back-end resolution of an older store and a  order free: the store counts as resolved or unresolved, and
claim decision at D+4 in one cycle           the load is claimed only if the store does not overlap it
store data arrival and the forwarding        order free: the load gets the store's bytes at once or
search of a load that needs it, in one       after it waits and reissues
cycle
drain of a commit-buffer entry and a load    order free: the load gets the store's bytes from the entry
that forwards from it, in one cycle          or from the cache
two committed stores to one byte             the younger store's byte is written last, since stores
                                             enter the commit buffer in program order and merge there
fence and younger stores                     no younger store enters the commit buffer until every older
                                             store has been written to a cache
fence and younger loads                      order free: a younger load may perform before the fence
                                             completes, and an invalidation or eviction of its line
                                             replays it until it commits (section 3.4)
line-crossing store and a snoop of either    the snoop sees that line's part with or without the other
line                                         part written, and never a part of an uncommitted store
                                             (section 6.1)
two non-cacheable accesses                   performed one at a time in program order, each after its
                                             start grant and after every older store has been written
                                             (section 3.6)
atomic or non-cacheable access and older     it starts only after every older store has been written to
stores                                       a cache (section 6.1)
atomic and a younger load that overlaps it   the load waits until the atomic has completed and reads
                                             what it left (section 5.3)
LR in flight and a younger load of its word  order free: the load may read before the LR performs
                                             (section 5.2)
AMO, LR or SC and a younger load of another  the load may perform first and is replayed by an
address                                      invalidation or eviction of its line until it
                                             commits, so it commits no older value than its line
                                             held when the atomic performed (section 6.1)
reservation and an AMO, LR or SC that        the reservation is left as it was (section 6.1)
faults on its address or translation
snoop and outstanding miss of one line       the snoop is answered as for a line not held; the L2
                                             never snoops between a grant and its acknowledgement
snoop and migration of one line              invalidate: answered from the migration buffer, the
                                             migration is cancelled and the waiters miss again to
                                             the L2; downgrade: the migration finishes in S
snoop and eviction of one line               answered from the writeback buffer
new request and pending eviction of one      the request waits until the L2 acknowledges the eviction
line
two misses on one line                       the second merges into the first MSHR
snoop invalidation and a claim decision at   a load claimed in that cycle owes a replay (section 3.5)
D+4 in one cycle
snoop and a new GetS or GetM of its line     the request is not offered until the L2 has taken the snoop
                                             answer; a request already offered stays offered unchanged,
                                             and the L2 orders it after the answer
snoop invalidation and an upgrade (GetM      the S copy is invalidated and the snoop answered with a
with ``shared_hint``) of its line            plain ack; an offered GetM keeps its hint, and the L2
                                             grants M with data (section 7)
snoop and a fill of either cache             a snoop of a line on a fill port waits until the fill
                                             installs it; a snoop of another line is accepted and its
                                             lookups run between the fill's steps (section 7)
snoop and a victim of its line               a victim reported while a snoop of its line is unanswered
                                             is sent after that answer (section 7)
two accepted snoops                          order free: each answer carries its line, and each is
                                             answered within 8 cycles of its acceptance
migration and an access to its line from     the access waits on the MSHR, and the first waiter
either cache                                 completes before the line may migrate back
recovery or flush and a miss or migration    the miss and any migration run to their end as for a live
started by a squashed load                   load, and no result is given for the squashed load
DTLB miss and a walk in flight               one walk at a time (section 3.8); the miss waits for the
                                             walk's end, is looked up again and walks only if it still
                                             misses
recovery or flush and a walk for a squashed  the request stays offered until the walker takes it, the
load                                         response is taken, and the entry is installed as for a
                                             live load (section 3.8)
snoop invalidation or eviction of a line     the load owes a replay, shown as in section 3.5
and a performed, uncommitted load of it
snoop downgrade and a performed,             no replay is owed, because the line stays readable
uncommitted load of its line
commit-buffer write and a fill or coherence  the write yields and is performed in a later cycle
lookup of its line in one cycle
two lines waiting for the fill port of one   filled in round-robin order within the bound of section 7
cache
load and store drain on one data-cache bank  the store takes the bank and the load is replayed
two loads on one data-cache bank             order free: one load reads the bank and the other
                                             is replayed from the load queue
load and store drain on one stack-cache      order free: a load that loses the bank is replayed
bank                                         from the load queue
``CNT_CLEAR`` write and a counter event      order free: events of that cycle and of the cycle
                                             before may be counted or lost, and counting restarts
                                             from zero
``BUSERR_STATUS`` clear and a dropped        ``PENDING`` stays set; ``BUSERR_ADDR`` holds either
commit-buffer entry                          that entry's address or the one it held
register write and a read in the next cycle  the read returns the written value (section 9)
register read and a counter event or bus     the read returns the value before the event (section 9)
error in one cycle
``CTRL.EARLY_EN`` write and a claim          the claim follows the old value (section 9)
decision at D+4 in one cycle
``CTRL.ELIM_EN`` write and a group in T2 in  the group follows the old value (section 9)
one cycle
counter event and squash of its load         a load squashed before or in its T2 cycle is not counted,
                                             and one squashed later stays counted (section 9)
load and line fill or snoop read             the fill or snoop takes all banks and the load is
                                             replayed
snoop and store drain or atomic of one line  the snoop goes first, except for a held line (next row)
snoop and a line held for an atomic or an    the hold goes first: the snoop is not accepted until the
LR reservation                               hold ends (section 7)
end of a hold and a new hold of its line     a snoop of the line that is offered when the hold ends is
                                             accepted first, and no hold of the line starts while it
                                             is offered (section 7)
SC and snoop invalidation of its line        the SC succeeds only if it is performed before the
                                             invalidation, and fails otherwise
LR and invalidation of its line in one       the reservation is not set
cycle
atomic and snoop or eviction between its     the atomic's write is dropped and the atomic starts
read and its write                           again (a snoop or an eviction can meet it only after
                                             the hold of section 7 has run out)
LR and a reservation already set             the LR's line replaces the reservation
snoop downgrade and the reserved line        the reservation stays, and an SC of the line upgrades it
                                             to M before it performs (section 7)
store or AMO of this core and the reserved   the reservation stays, so a later SC of the line succeeds
line                                         (section 6.1)
recovery or full flush and the reservation   the reservation stays, because a squashed LR, SC, AMO or
                                             store never reaches the data cache (section 3.6)
sfence.vma or satp write and a walk in       the walk's response is taken and its entry is not
flight                                       installed (sections 3.7 and 3.8)
issue transfer and squash of its uop in one  the uop is discarded with the squashed path (section 3.3)
cycle
sfence.vma or satp write and a claim or      held off between the bounds of section 3.7
early store resolution
raised sfence.vma or satp-write request and  a recovery squashes only younger uops and the request
a recovery or flush                          stays; the core raises no full flush while the request is
                                             up
raised start request and a full flush        the request is low in the flush cycle, and no flush comes
                                             from the grant until the uop commits (section 3.6)
sfence.vma or satp write and older stores    done is given only after every older store has been written
                                             to a cache (section 3.7)
register request and a recovery or flush in  the request is performed, because the block squashes no
one cycle                                    register request
change of ``core_lsu_sys`` in a full-flush   the flush squashes every uop decoded with the old value,
cycle and accesses in flight                 committed stores keep the physical addresses they were
                                             given, and every later access uses the new value
                                             (section 3.7)
===========================================  ===========================================================

7. L2 protocol
==============

The L2 is the ordering point for every line and keeps a directory. This L1
holds a line in at most one of its two caches, in state M, E or S.

================  =====================================================================
Message           Rule
================  =====================================================================
GetS              asks for a line to read; granted S or E
GetM              asks for a line to write; ``shared_hint`` when this L1 held the line in S
                  in either cache when the request was formed (an upgrade) and no snoop
                  invalidation of the line was accepted before the request is offered;
                  a copy dropped silently as a victim under upgrade keeps the hint, and
                  the request and its hint do not change once offered; granted M with
                  data, hint or not
Grant             two beats, then the L1 sends a grant acknowledgement; the L2 sends no
                  snoop for the line between the grant and the acknowledgement
PutM              two beats of a dirty victim; acknowledged by an eviction ack
Eviction notice   a clean victim (S or E); acknowledged by an eviction ack
Snoop             invalidate or downgrade; answered by an ack, with two beats of data when
                  the line was M; a line not held is answered with a plain ack
NC read, write    one naturally aligned access of up to 8 bytes; answered with NC data or
                  an NC ack
Error             a response with ``error`` set; a grant with error installs nothing
================  =====================================================================

A GetS or GetM for a line that has a PutM or an eviction notice outstanding is
not sent until that eviction is acknowledged. Without this rule a new request
could reach the L2 ahead of the eviction, and the late eviction would remove
this L1 from the directory while it still holds the line.

``lsu_l2_snp_ready`` rises only in a cycle in which a snoop is offered, so the
L2 offers a snoop without waiting for ready.
The L1 answers every snoop within 8 cycles of accepting it, not counting
cycles in which the L2 holds ``l2_lsu_srsp_ready`` low. To keep this bound,
``lsu_l2_snp_ready`` is low while two accepted snoops are unanswered, and
snoop answers take the snoop-response channel ahead of PutM and eviction
notices at message boundaries. Snoop ready is also low for a cycle in which a
cache's coherence port is busy, while a fill port has priority (below), and
while the offered snoop's line is on a fill port, from the cycle after its
fill starts to the cycle of its install. The line is then in neither its cache
nor a line buffer that a snoop probes. Only a line that migrates between the
two caches can be snooped there, because the L2 sends no snoop for a line
between its grant and the acknowledgement. A snoop of any other line is
accepted while fills are offered or in flight. Its lookups take each cache's
tag, state and data arrays between the steps of the fill, which pauses for
them. The detailed rules of the protocol, and the model runs behind them, are
in the Coherence Protocol document. ``lsu_l2_rsp_ready`` is always high
outside reset, because every MSHR owns a fill buffer.

A snoop of a migrating line waits for the install of its fill, which takes
the cycles given below, and then for any hold of section 7.1 that the
install starts. The first waiter of a migration is the access that missed on
the wrong side (a load, a commit-buffer write or an atomic).

Evictions have a bound of their own on the snoop-response channel. The L1
counts the snoop answers that start while a PutM or eviction notice waits, and
clears the count when an eviction starts. Once two answers have gone ahead of
a waiting eviction, ``lsu_l2_snp_ready`` is low until an eviction starts. The
snoops already accepted are answered first, so their 8-cycle bound holds, and
the first message boundary without an answer ready starts an eviction. The
writeback buffer holds 8 entries and starts its evictions in rotation, so a
PutM or eviction notice starts no later than the 80th cycle in which
``l2_lsu_srsp_ready`` is high, counted from the cycle after the cache reports
its victim. The victim is reported before its fill installs the new line, so
the bound also holds when counted from the grant acknowledgement of that line.
A fill that waits for a writeback entry therefore waits for this bound and the
L2's eviction acknowledgement, and no longer.

A snoop accepted during a fill can take the fill's future victim to S before
the victim is chosen. A victim reported while a snoop of its line is
unanswered is therefore sent only after that answer, and its bound above
counts from the cycle after the answer is taken. The answer comes within 8
cycles of the snoop's acceptance, which precedes the victim report. A victim
reported before the snoop was accepted keeps its turn, and its notice shows
the state that the L2 snooped.

A line waits in its MSHR's fill buffer from the cycle after the last beat of
its grant (or after its migration read) until its fill to the cache starts.
Each cache has one fill port, and the waiting MSHRs take it in round-robin
order from the MSHR after the last one filled on that port. A waiting line
therefore starts its fill no later than the 16th cycle of its wait in which
the port is free and not held back. The port is free while no fill to its
cache is offered or in flight. It is held back in a cycle in which a snoop is
accepted or has a cache lookup outstanding, and in a cycle in which the
writeback buffer has no entry for the fill's victim. The stack-cache port
needs two free entries unless a data-cache fill already holds one. A fill keeps
its port for as long as its cache takes to install the line, which grows while
coherence lookups and commit-buffer writes use the cache, while every way of
its set is held (below) and, in the data cache, while its atomic engine holds
an AMO, LR or SC or waits to take again an atomic whose line was installed
for it, which lasts at most ATOMIC_HOLD cycles from that install (section
7.1). A snoop invalidation that cancels a migration ends
the wait of its line.

Snoops hold a fill port back for a bounded number of clock cycles, because
a port that has waited too long gains priority over snoops. Each port counts
the cycles in which a line waits for it while it is free and the writeback
buffer has an entry for the fill's victim. The count starts afresh with each
fill start on the port and is cleared while no line waits for it. Once the
count reaches FILL_WAIT (16), the port has priority from the next cycle until
a fill starts on it. ``lsu_l2_snp_ready`` is low while either port has
priority, except in a cycle in which that port's waiting line has no
writeback entry, because the entry depends on an eviction acknowledgement
from the L2. The snoops accepted before the priority end their cache lookups
within 5 cycles, after which snoops no longer hold the port back. A fill port
with lines waiting therefore starts a fill no later than the 22nd counted
cycle (FILL_WAIT + 6), counted from the start of the wait or from its last
fill start. Once started, the fill installs in the time given below, which
snoops of other lines can lengthen.

As an example, take a single line waiting for the data-cache port, with no
other fill waiting or in flight, an empty writeback buffer, no commit-buffer
write, no held way in its set and no MSHR lookup of the data cache. Whatever
snoops the L2 offers, its fill starts no later than 22 cycles after the last
beat of its grant and, with two of every 6 cycles left for its steps, the
line is installed no later than 48 cycles after that beat. The grant
acknowledgement is offered in the cycle after the install.

Alone, a data-cache fill takes at least 5 cycles, 7 with a dirty victim,
and a stack-cache fill installs 2 cycles after it is taken. Each snoop
accepted while a fill is in flight delays its install by at most 3 cycles in
the data cache (the snoop's tag cycle and its two bank reads) and by 1 cycle
in the stack cache (its lookup cycle). At most two snoops are unanswered and
a snoop keeps its slot for at least 6 cycles, so at most two snoops are
accepted in any 6 consecutive cycles, and a stream of snoops leaves a
data-cache fill at least two of every 6 cycles for its bank steps.

Grant acknowledgements are offered in the same round-robin order, starting
from the MSHR after the last one acknowledged. An acknowledgement becomes due
in the cycle after its line is installed. It is taken no later than the 16th
cycle, counted from that one, in which ``l2_lsu_ack_ready`` is high.

While a line is held (section 7.1), by the shared hold register or by a
load or store install hold, the cache that holds it never chooses it as the
victim of a fill. No PutM or eviction notice of the line is therefore sent
while the hold lasts, so an atomic completes on the line installed for it, a
load completes on the install that started its hold and a commit-buffer
write is performed on it. A fill to the set of a held line takes another way.
The rule follows the hold itself, whatever started it. Atomics run only in
the data cache (section 6.1), so the stack cache holds lines for loads and
commit-buffer writes only.

When every way of a fill's set is valid and held, the fill waits on its port
and chooses its victim again once a way is no longer held. A fill that
rewrites its own line held in S chooses no victim and never waits. The shared
register holds one line, so a set of two or more ways is filled with holds
only by load and store install holds. Each of these starts in the cycle after
an install on the fill port of its cache and lasts at most LOAD_HOLD cycles,
and the waiting fill keeps that port, so no new install hold of either kind
starts in that cache while it waits. The wait therefore ends no later than
LOAD_HOLD (16) cycles after the last install on the same port, plus the cycles
in which the cache's own pipe serves coherence lookups and commit-buffer
writes ahead of the fill. The victim is chosen after this wait and reported
before the install, so the eviction bound above, counted from the victim
report or from the grant acknowledgement of the new line, is unchanged.

An L2 error on a fill leaves the line uncached and fails every load waiting on
it with an access fault, a claimed early load included. A committed store
whose GetM fails cannot trap precisely, so its commit-buffer entry is dropped,
its physical address is logged in ``BUSERR_ADDR`` and the bus-error interrupt is
raised. A committed store that waits on a fill whose grant has error is
dropped and logged as for a failed GetM.

An AMO, LR or SC whose fill returns an L2 error is not performed. It writes
neither memory nor rd, clears the reservation whichever line it covers, and
completes with an access fault (section 8). An SC without a reservation fails
without a request, so an SC meets an L2 error only on the upgrade of its
reserved line from S (after a snoop downgrade, for example). Because a grant
with error installs nothing, the L2 keeps listing that S copy after a failed
upgrade. This L1 may still hold it or may have dropped it silently as a
victim under upgrade (Coherence Protocol document, section 1.2), so a later
GetS of the line is legal.

7.1 Snoop holds
---------------

A line can be held against snoops for an atomic, for an LR reservation, or for
the load or commit-buffer write that missed on it. While a line is held,
``lsu_l2_snp_ready`` is low while the offered snoop is for that line. The
snoop channel waits behind a snoop kept off this way, and a snoop of another
line offered when none waits is accepted as usual. The 8-cycle answer bound
counts from acceptance, so a snoop kept waiting by a hold does not count
against it. The install, LR lookup and reservation holds share one register,
so they hold one line at a time, and a hold of these kinds that starts on
another line ends the current one. Every MSHR keeps a load or store install
hold of its own, so any number of lines can be held for loads and stores at
once, beside the shared one. The holds are listed below. Each starts in the
cycle given and ends in the cycle after its end event or after its cycle
count, whichever comes first.

=============  ======================================  ================================  =========================
Hold           Starts                                  Ends after                        Cycle count
=============  ======================================  ================================  =========================
install        the cycle after a line is installed in  the atomic completes              ATOMIC_HOLD (32)
               the data cache in M or E for the miss   (``lsu_core_st_done``)
               of an AMO, LR or SC
LR lookup      the third cycle after the start of an   the data cache answers the LR     ATOMIC_HOLD (32)
               LR is granted (section 3.6)             without setting the reservation
reservation    the second cycle after the LR performs  the reservation is cleared        LRSC_HOLD (64), then
               and sets the reservation                (section 6.1)                     ATOMIC_HOLD (32) from the
                                                                                         SC start
load install   the cycle after a line is installed in  the load completes or is gone     LOAD_HOLD (16)
               either cache for an MSHR whose first    (Coherence Protocol document,
               waiter is a load                        section 1.2, rule 8), or the
                                                       line leaves its cache
store install  the cycle after a line is installed in  the write is performed, or the    LOAD_HOLD (16)
               either cache in M or E for an MSHR      line leaves its cache
               whose first waiter is a commit-buffer
               write
=============  ======================================  ================================  =========================

A store install hold is kept by its MSHR exactly as a load install hold, with
the same flag, count and registered match, and every rule below that names
load install holds applies to store install holds as well. An MSHR has one
first waiter, so it keeps at most one of the two.

The match of the offered snoop against the load install holds is taken from
a register, because ``l2_lsu_snp`` to ``lsu_l2_snp_ready`` is a path from
input to output. While any line is held for a load, ``lsu_l2_snp_ready`` is
therefore low in the first cycle of every snoop offer, whatever its line, and
from the second cycle on it depends on the holds of the offered line only.
This relies on the rule of every valid/ready channel that an offer stays
unchanged until it is taken.

A hold of a line passes from one row to the next without a gap when the same
line needs it. The LR lookup takes over the install hold of the LR's own
miss and keeps its count. The reservation hold takes over the LR lookup or
the install hold of that line and starts its count afresh. When the SC of the
reserved line starts, the reservation hold restarts its count once with
ATOMIC_HOLD cycles, counted from the third cycle after the SC's start is
granted. A start of any hold on the line already held changes nothing else,
also in the last cycle of that hold, so a second LR of the reserved line
neither restarts nor extends the hold and starts no hold of its own when the
current one ends.

When a hold of any kind ends, for any reason, while a snoop of its line is
offered, no hold of that line, of any kind, starts until that snoop is
accepted. No hold of the shared register starts on a line while a load install
hold of that line refuses an offered snoop, whether or not the load hold ends
in that cycle. A snoop is therefore kept waiting by the shared register's
holds for at most 128 cycles in a row (ATOMIC_HOLD, LRSC_HOLD and
ATOMIC_HOLD), and by load and store install holds alone for at most LOAD_HOLD
+ 1 (17) cycles in a row, the first cycle of its offer included. A load or
store install hold can overlap the holds of the shared register on the same
line, so a snoop is kept waiting by holds of every kind for at most 145 cycles
in a row (128 + LOAD_HOLD + 1), after which it waits only for the other
conditions of ``lsu_l2_snp_ready`` above.

A load that is the first waiter of its MSHR is woken at the install and
normally completes within a few cycles, well inside LOAD_HOLD. It then
completes on the first install of its line, even while a snoop of the line
is offered right after every grant acknowledgement and while further fills
to the line's set follow, because no fill chooses the held line as its
victim (section 7). A load that merged into
the MSHR of another access is woken at the same install but has no hold of
its own, so it can miss again and then becomes the first waiter of a new
MSHR.

A commit-buffer write that is the first waiter of its MSHR is woken at the
install in the same way and is normally performed within a few cycles, well
inside LOAD_HOLD. A committed store is therefore written on the first grant
of its line in M or E, even while a snoop of the line is offered right after
every grant acknowledgement. A write that merged into the MSHR of another
access has no hold of its own, as for loads.

An atomic performs its write and completes within ATOMIC_HOLD cycles of its
install, so it completes on the first grant of its line in M even while a
snoop of the line waits behind every grant. Because the acknowledgement is
taken no earlier than the cycle after the install, a test can check this at
the ports: the atomic completes no later than 31 cycles after its grant
acknowledgement is taken, and no snoop of its line is accepted in between. A
line installed in S is never held, also for an LR, because the atomic waits
for the grant of its upgrade and performs only in M or E (section 6.1).

An LR and an SC to the same line, with no other AMO, LR or SC between them,
form a constrained pair. One that faults on its address or its translation
does not count (section 6.1). The SC of such a pair succeeds on that try,
whatever snoops the L2 offers, when all of the following hold:

1. the SC's start is granted no later than LRSC_HOLD - 1 (63) cycles after
   the cycle in which the LR that started the line's current hold performs
   (a later LR of the held line changes nothing, as above),
2. the SC finds its line in the data cache and performs within ATOMIC_HOLD
   cycles of its start, as an SC that hits does,
3. when the LR reached the data cache, no snoop of its line that an earlier
   hold had refused, or that a load install hold of the line refused, was
   still offered (the rules above).

A held line is never chosen as a victim (section 7), so no eviction takes the
line between the LR and the SC while the hold lasts, whatever load and store
install holds the set carries.

A constrained LR/SC loop of up to 16 integer instructions between the LR and
the SC meets the first two conditions when the SC reaches the head of the
window without waiting on other memory traffic. The third condition can fail
on at most one try after each hold of the line, and only while the second
agent's snoop is still offered, so the loop and the second agent alternate
and both make progress.

8. Errors
=========

Page faults and access faults are returned with their cause and tval on the
result or store-completion port, and the core traps at commit. The tval is
the virtual address of the access. When an access split at a line boundary
faults in its second part only (a fault of the next page, or an L2 error on
the next line's fill), tval is the address of that part's first byte. A leaf
PTE whose PPN is wider than 32 bits, so that its page lies outside the 44-bit
physical address space, an L2 error on the fill of a load or an atomic, an
error response to a non-cacheable read or write, and the non-cacheable
accesses named in section 3.4 raise an access fault. The cause of an access
fault depends on the uop, as listed below.

==================  =====  ======================
Uop                 Cause  Exception
==================  =====  ======================
load, LR            5      load access fault
store, AMO, SC      7      store/AMO access fault
==================  =====  ======================

The DTLB never sets A or D: A clear, or D clear on a store, raises a page
fault. Under Sv39 a virtual address whose bits 63:39 are not all equal to bit
38 raises a page fault, and so does one under Sv48 whose bits 63:48 are not
all equal to bit 47. The walk request carries only VA bits 47:12, so the fault
on bits 63:48 is raised by the block and not by the walker. Translation faults
never reach a claimed load, because a load that would fault is dropped to the
normal path.

The leaf checks of a PTE whose PPN is wider than 32 bits come before its
access fault. An access that fails the U, SUM, MXR, R or W check, or finds A
clear, or D clear on a store, raises a page fault, and only an access that
passes them raises the access fault. The DTLB keeps such a translation like
any other, so the checks use the privilege, SUM and MXR in force at each
access. The micro-TLB never takes it, so an early load of its page is dropped
in DROP_UTLB_MISS.

9. Registers
============

The registers are 64 bits wide at 8-byte offsets and are read and written
through ``core_lsu_reg_req``. A read returns its data on ``lsu_core_reg_rsp`` in
the next cycle, and a write gives no response. Writes to read-only registers
and to undefined offsets are ignored, and undefined offsets read as zero. An
offset that is not a multiple of 8 is undefined. A
write takes effect in the next cycle, so a read in that cycle returns the
written value. Bits that the table does not define read as zero and are
ignored on a write. A read returns the register as it stood at the start of
the request cycle, so a bus error of that cycle is seen only by a later read.
The event counts are registered before the counters add them, so a read sees
a counter event of cycle c (T2 or D+4) from c+2 on. The table is generated from the register list with the
register header and the register constants.

.. include:: registers.rst

The counters count loads at T2 by cause of resolution, and resolved loads at D+4
by cause of claim or drop. A load is a uop of class ``OP_LOAD``, integer or
floating point, so LR, SC and AMOs are not counted. A load squashed before or
in its T2 cycle is not counted, and one squashed later stays counted. They wrap at 2^64 and are cleared by reset and by
writing 1 to ``CTRL.CNT_CLEAR``. A write of ``CTRL`` with ``CNT_CLEAR`` set
also writes the other ``CTRL`` fields. A read has no side effect on any
register.

``CONFIG`` has no reset value because it reads the build options of the
instance. ``lsu_core_buserr_irq`` is high while ``BUSERR_STATUS.PENDING`` and
``CTRL.BUSERR_IE`` are both set. A write of ``CTRL.EARLY_EN`` applies to
claims decided from the next cycle on, and a write of ``CTRL.ELIM_EN`` to
groups whose T2 is in the next cycle or later. Section 6.2 gives the outcome
of a register write that meets a counter event or a bus error.

10. Unit outputs
================

The block is built from the nine units below, and each is synthesized and
checked from reset on its own. The class of every unit output is therefore
given here, in the terms of section 3. A struct output of class "valid,
payload" follows the rule of section 3.10: its ``valid`` field is of class
valid and every other field is payload qualified by it. Outputs marked "see
below" are classed field by field in section 10.10. Widths are those of the
structs of ``wd_pkg``. Every unit input is driven by an output of another
unit or by a port of the block, and has no class of its own.

10.1 Tracker and checkpoints (``wd_rvt``)
-----------------------------------------

The outputs of the tracker are listed below.

======================  =======  ==============  ============================================================
Output                  Width    Class           Meaning
======================  =======  ==============  ============================================================
rvt_all_kill            30       see below       recovery or flush, combinational from ``core_lsu_recover``
                                                 and ``core_lsu_flush``
rvt_lq_ckpt_tails_next  24 x 7   payload         load-queue tail of each checkpoint row in the next cycle,
                                                 qualified by a recovery (``core_lsu_recover.valid``) to a
                                                 row that a branch has taken
rvt_sq_ckpt_tails_next  24 x 7   payload         store-queue tail of each checkpoint row in the next cycle,
                                                 qualified as ``rvt_lq_ckpt_tails_next``
rvt_core_elim_t2        4 x 78   valid, payload  eliminations of the group in T2 (section 3.2)
rvt_eau_mem_t2          4 x 112  valid, payload  memory uops leaving T2, one per slot, valid in D+3
rvt_regs_evt            27       valid           load counts of the cycle by cause of resolution
======================  =======  ==============  ============================================================

10.2 Early address unit with the disambiguator (``wd_eau``)
-----------------------------------------------------------

The outputs of the early address unit are listed below.

===================  =======  ==============  ============================================================
Output               Width    Class           Meaning
===================  =======  ==============  ============================================================
eau_top_fed_tail_d   4 x 6    level           disambiguator tail after each slot
eau_dtlb_refill_req  41       valid, payload  micro-TLB refill lookup
eau_core_claim_d4    4 x 16   valid, payload  claim decisions (section 3.2)
eau_lq_claim_d4      4 x 116  valid, payload  claimed loads, to the load queue
eau_sc_rd_req        2 x 54   valid, payload  early stack-cache reads
eau_sc_rd_kill       2 x 1    valid           cancels the early read of the previous cycle on the port
eau_lq_dc_req        51       valid, payload  claimed data-cache load from the EIQ
eau_cb_probe_d4      4 x 47   valid, payload  commit-buffer overlap probe of each claimable load
eau_regs_evt         33       valid           claim and drop counts of the cycle
===================  =======  ==============  ============================================================

10.3 Load queue (``wd_lq``)
---------------------------

The outputs of the load queue are listed below.

======================  =======  ==============  ============================================================
Output                  Width    Class           Meaning
======================  =======  ==============  ============================================================
lq_top_dec_ready_d      1        ready           the group's loads fit
lq_top_alloc_d          4 x 14   see below       LQ index of each slot
lq_top_tail_d           4 x 7    level           load-queue tail after each slot
lq_core_ld_issue_ready  2 x 1    ready           load port accepts
lq_eau_dc_ready         1        ready           a pipe takes the claimed data-cache load
lq_eau_sc_busy          2 x 1    level           stack-cache ports the load queue takes in the next cycle
lq_dtlb_req             2 x 66   valid, payload  DTLB lookup, E2
lq_dc_index_e2          2 x 15   valid, payload  data-cache index, E2
lq_dc_req_e3            2 x 54   valid, payload  data-cache tag compare and read, E3
lq_sc_rd_req            2 x 54   valid, payload  back-end stack-cache reads
lq_sq_fwd_req_e3        2 x 54   valid, payload  forwarding search, E3
lq_mhu_nc_req           113      valid, payload  non-cacheable load
lq_mhu_miss_idx         4 x 6    payload         load-queue index behind load miss ports 0, 1, 3 and 4, in
                                                 the cycle of the miss. Element p is qualified by the valid
                                                 of the caches' miss request on the same port
                                                 (``dc_mhu_miss[0]``, ``dc_mhu_miss[1]``, ``sc_mhu_miss[0]``,
                                                 ``sc_mhu_miss[1]``)
lq_mhu_settled          64 x 1   level           entry has its data, its fault or the first part of a
                                                 line-crossing load, waits for store data, or is free
lq_core_result          4 x 148  valid, payload  results (section 3.4)
lq_rvt_learn            4 x 78   valid, payload  load results for learning
lq_core_replay          9        valid, payload  replay request (section 3.5)
lq_core_start_req       9        valid, payload  ordered-start request of a non-cacheable load
======================  =======  ==============  ============================================================

10.4 Store queue and commit buffer (``wd_sq``)
----------------------------------------------

The outputs of the store queue are listed below.

======================  =======  ==============  ============================================================
Output                  Width    Class           Meaning
======================  =======  ==============  ============================================================
sq_top_dec_ready_d      1        ready           the group's store-queue uops fit
sq_top_alloc_d          4 x 14   see below       SQ index of each slot
sq_top_tail_d           4 x 7    level           store-queue tail after each slot
sq_core_st_issue_ready  1        ready           store port accepts
sq_core_st_done         149      valid, payload  store completion (section 3.4)
sq_rvt_learn            78       valid, payload  rd values of AMO, LR and SC for learning
sq_dtlb_req             66       valid, payload  DTLB lookup of the store pipe
sq_dtlb_drained         1        level           no store in flight, for the wait of an sfence.vma or satp
                                                 write (section 3.7)
sq_lq_drained           1        level           no committed store in the store queue and the commit buffer
                                                 empty, for the start of a non-cacheable load
sq_lq_fwd_rsp_e4        2 x 152  valid, payload  forwarding answer, E4
sq_all_resolve          63       see below       store address resolved
sq_lq_data              7        valid, payload  data of an AMO or SC store-queue entry has arrived
sq_eau_to_cb            2        valid           store-queue entries freed at the head in the cycle
sq_eau_inflight         7        level           store-queue occupancy
sq_eau_empty            1        level           store queue and commit buffer empty
cb_eau_probe_hit_d4     4 x 1    level           answer to ``eau_cb_probe_d4`` in its cycle
cb_dc_wr_req            117      valid, payload  commit-buffer write to the data cache
cb_sc_wr_req            117      valid, payload  commit-buffer write to the stack cache
sq_dc_amo_req           117      valid, payload  AMO, LR or SC to the data cache
sq_dc_resv_clear        1        valid           clears the reservation after an atomic's L2 error
sq_mhu_nc_req           113      valid, payload  non-cacheable store
sq_core_start_req       9        valid, payload  ordered-start request (section 3.6)
sq_regs_buserr          45       valid, payload  dropped commit-buffer entry and its address
======================  =======  ==============  ============================================================

10.5 Stack cache (``wd_sc``)
----------------------------

The outputs of the stack cache are listed below.

=================  =======  ==============  ============================================================
Output             Width    Class           Meaning
=================  =======  ==============  ============================================================
sc_lq_rd_rsp       2 x 143  valid, payload  read answers
sc_cb_wr_ready     1        ready           write port accepts
sc_cb_wr_rsp       7        valid, payload  write answer
sc_mhu_miss        3 x 41   valid, payload  misses of read ports 0 and 1 and of the write port
sc_mhu_coh_ready   1        ready           coherence port accepts
sc_mhu_coh_rsp     516      valid, payload  coherence answer
sc_mhu_fill_ready  1        ready           fill port accepts
sc_mhu_fill_done   8        valid, payload  fill installed, with its MSHR and way
sc_mhu_victim      553      valid, payload  victim of a fill
=================  =======  ==============  ============================================================

10.6 Data cache (``wd_dc``)
---------------------------

The outputs of the data cache are listed below.

=================  =======  ==============  ============================================================
Output             Width    Class           Meaning
=================  =======  ==============  ============================================================
dc_lq_rsp_e4       2 x 143  valid, payload  load answers, E4
dc_cb_wr_ready     1        ready           write port accepts
dc_cb_wr_rsp       7        valid, payload  write answer
dc_sq_amo_ready    1        ready           atomic port accepts
dc_sq_amo_rsp      72       valid, payload  atomic answer
dc_mhu_miss        3 x 41   valid, payload  misses of load pipes 0 and 1 and of the store and atomic
                                            port
dc_mhu_coh_ready   1        ready           coherence port accepts
dc_mhu_coh_rsp     516      valid, payload  coherence answer
dc_mhu_fill_ready  1        ready           fill port accepts
dc_mhu_fill_done   8        valid, payload  fill installed, with its MSHR and way
dc_mhu_victim      553      valid, payload  victim of a fill
dc_mhu_resv        81       see below       reservation and atomic-engine events for the snoop holds
=================  =======  ==============  ============================================================

10.7 DTLB (``wd_dtlb``)
-----------------------

The outputs of the DTLB are listed below.

=====================  ======  ==============  ============================================================
Output                 Width   Class           Meaning
=====================  ======  ==============  ============================================================
dtlb_lq_rsp            2 x 49  valid, payload  lookup answers of the load pipes, E3
dtlb_sq_rsp            49      valid, payload  lookup answer of the store pipe
dtlb_eau_refill_rsp    99      valid, payload  micro-TLB refill answer
dtlb_all_wake          1       valid           pulse two cycles after a walk response
dtlb_eau_flush         56      valid, payload  micro-TLB entries to drop
dtlb_eau_gen           4       level           current TLB generation
dtlb_core_sfence_done  1       valid           completion of the sfence.vma or satp write
dtlb_ptw_req           53      valid, payload  walk request (section 3.8)
=====================  ======  ==============  ============================================================

10.8 Miss handling (``wd_mhu``)
-------------------------------

The outputs of the miss-handling unit are listed below.

==================  =======  ==============  ============================================================
Output              Width    Class           Meaning
==================  =======  ==============  ============================================================
mhu_cache_miss_rsp  6 x 5    see below       answer to the miss request of each miss port, in its cycle
mhu_all_wake        6        valid, payload  MSHR ended, line installed or failed
mhu_all_mshr_free   1        valid           an MSHR was freed
mhu_all_inval       2 x 39   valid, payload  line invalidated by a snoop or evicted
mhu_lq_nc_ready     1        ready           non-cacheable port of the load queue accepts
mhu_sq_nc_ready     1        ready           non-cacheable port of the store queue accepts
mhu_all_nc_rsp      67       valid, payload  non-cacheable answer
mhu_dc_coh_req      43       valid, payload  coherence request to the data cache
mhu_dc_fill         557      valid, payload  fill of the data cache
mhu_dc_hold         39       valid, payload  line of the shared hold register
mhu_dc_load_hold    16 x 10  valid, payload  set and way of each MSHR's load or store install hold
                                             in the data cache
mhu_sc_coh_req      43       valid, payload  coherence request to the stack cache
mhu_sc_fill         557      valid, payload  fill of the stack cache
mhu_sc_load_hold    16 x 10  valid, payload  set and way of each MSHR's load or store install hold
                                             in the stack cache
mhu_l2_req          119      valid, payload  L2 request channel (section 3.9)
mhu_l2_snp_ready    1        ready           snoop accepted (section 7)
mhu_l2_srsp         304      valid, payload  snoop-response channel
mhu_l2_rsp_ready    1        ready           response channel, high outside reset
mhu_l2_ack          6        valid, payload  grant acknowledgement
==================  =======  ==============  ============================================================

10.9 Register block (``wd_regs``)
---------------------------------

The outputs of the register block are listed below.

====================  =====  ==============  ============================================================
Output                Width  Class           Meaning
====================  =====  ==============  ============================================================
regs_core_rsp         65     valid, payload  read data (section 9)
regs_all_ctrl         2      level           ``CTRL.EARLY_EN`` and ``CTRL.ELIM_EN``, both 1 after reset
regs_core_buserr_irq  1      valid           bus-error interrupt (section 9)
====================  =====  ==============  ============================================================

10.10 Outputs classed by field
------------------------------

In the struct outputs below a one-bit field other than ``valid`` is a valid
or a level, or a payload field has another qualifier. Their fields are listed
below. ``order_valid`` is the resolution pulse without the squash of its cycle,
and ``valid`` implies it. The fields of ``dc_mhu_resv`` are events and state of
the atomic engine, all low while no LR or SC is in flight and no reservation
is set.

============  ==============================  ======================================  ==========================
Unit          Output                          Fields                                  Class
============  ==============================  ======================================  ==========================
wd_rvt        rvt_all_kill                    recover, flush                          valid
                                              rob_tag, tails                          payload of ``recover``
wd_lq, wd_sq  lq_top_alloc_d, sq_top_alloc_d  ld_valid, st_valid                      level
                                              lq_idx                                  payload of ``ld_valid``
                                              sq_idx                                  payload of ``st_valid``
wd_sq         sq_all_resolve                  valid, order_valid                      valid
                                              sq_idx, sq_ptr, paddr, bytes            payload of ``order_valid``
wd_dc         dc_mhu_resv                     look_start, look, set, sc_start, valid  valid
                                              look_line                               payload of ``look``
                                              line                                    payload of ``valid``
wd_mhu        mhu_cache_miss_rsp              accepted                                level
                                              mshr                                    payload of ``accepted``
============  ==============================  ======================================  ==========================

=====================================================
Wodonga-LSU Coherence Protocol
=====================================================

1. Protocol
===========

The L1 side of the subsystem holds a line in at most one of its two caches,
the stack cache (SC) and the data cache (DC), in MESI state. The L2 is the
ordering point for every line and keeps a directory entry for this L1. It
serves one transaction per line at a time, and a line is busy from the grant
to its grant acknowledgement and from a snoop to its answer. A line moves
between the two caches by migration, which the L2 never sees.

1.1 Channels and messages
-------------------------

The messages on the five L2 channels are listed below. The snoop-response
channel carries three kinds of message from the L1, and the L2 always
accepts it, whatever the state of the line.

============== ========= =====================================================
Channel        Direction Messages
============== ========= =====================================================
request        L1 to L2  GetS, GetM (with the S hint), non-cacheable read and
                         write, each with the MSHR index
snoop          L2 to L1  invalidate, downgrade to S
snoop response L1 to L2  snoop acknowledgement (with data when the line was
                         M), PutM with data, clean eviction notice
response       L2 to L1  grant in S, E or M with two data beats, eviction
                         acknowledgement, non-cacheable data, error flag
grant ack      L1 to L2  grant acknowledgement
============== ========= =====================================================

A GetM carries the S hint when this L1 held the line in S, in either cache,
when the MSHR formed the request, which makes it an upgrade. The MSHR finds
this by looking up the requesting cache itself (section 2.2), and a line
installed in S for a store gives the hint at once (rule 8). A snoop
invalidation of the line before the request is offered clears the hint. An S
copy dropped silently as a victim under upgrade (rule 5) keeps it, because
the L2 still lists that copy. Once offered, the request and its hint stay
unchanged until the L2 takes it.

The L2 answers every GetM with a grant in M that carries both data beats,
with the hint or without it, and the L1 installs the granted data over any S
copy it still holds. There is no grant without data, so the L1 never depends
on its S copy surviving until the grant (rule 5 lets that copy leave
silently). The hint is advisory: the L2 decides from its own directory and
must never rely on the hint, because of the upgrade race below.

In the upgrade race the L2 orders an invalidation of the line ahead of the
GetM while the GetM is outstanding (offered, or taken and not yet granted).
The L1 answers the snoop as for any S line: the copy goes to I, the load
queue is notified, and no data is sent. The MSHR stays in its request or wait
phase. The L2 then takes the GetM with the hint set, finds that its directory
no longer lists this L1, and grants M with data as for any GetM. The L1
installs the granted data and the store completes on it. An L2 that reads the
hint as proof of a valid S copy would answer without the other agent's data
and lose its write, which is why no answer without data exists.

1.2 Rules of the L1
-------------------

The L1 keeps the rules below. The rules marked *model* were added because a
model run found a counterexample without them (section 4).

#. A GetS or GetM for a line with a PutM or clean eviction notice pending is
   held until the eviction acknowledgement for that line arrives.
#. A writeback buffer entry stays until its eviction acknowledgement, even
   after a snoop has been answered from it.
#. A snoop that finds an unsent PutM in the writeback buffer takes its data
   into the answer, and the entry is then sent as a clean eviction notice. A
   PutM whose first beat has been offered is sent whole, ahead of the answer
   (*model*).
#. The grant acknowledgement is offered no earlier than the cycle after the
   line is installed, in the round-robin order of section 7 of the
   Interface Specification, so the snoop pipeline never looks up a fill
   buffer. A snoop to a line whose
   MSHR holds an uninstalled grant is a protocol error. The message model
   also passes with the acknowledgement sent on receipt of the grant, but
   only if snoops then look up the fill buffers.
#. An S line whose MSHR is upgrading it (GetM pending or sent) and that is
   picked as a victim leaves without a notice. The GetM brings the line
   back in M; a notice behind it would clear the directory entry of the new
   owner (*model*). The data cache also avoids picking such a way.
#. A store that would write a line in the cycle a coherence lookup or a fill
   changes that line's state yields and retries. The lookup or fill touches
   its own line and the victim it evicts (*model*).
#. Every invalidation that finds the line in a cache or a migration buffer,
   and every eviction of a line, is reported to the load queue.
#. An installed line stays with its MSHR until the first access that waited
   on it has completed or is gone. The first waiter is the access whose miss
   allocated the MSHR. A load completes when it has its data or fault, or its
   first part when it crosses a line, or when it is sent to wait for the data
   of an older store, and a squashed or committed load is gone. A load
   waiting for store data reads the line again once the data arrives, and
   that data can depend on the other cache (an AMO starts only after the
   commit buffer has drained), so the load must not keep the line. A
   commit-buffer write completes when a write of the line is performed at the
   store port of the cache that holds it, and an atomic when it reports its
   completion. Neither can be squashed. While the line is held, every new
   miss on it is refused and retried after an MSHR is freed, so the line
   cannot migrate back. A line installed in S for an MSHR with write intent
   is not held: the MSHR sends a GetM with the hint at once and wakes its
   waiters only after that grant, because a store could not complete on the S
   copy. A snoop of the held line, or its eviction, ends the hold, since the
   line is gone or may no longer serve a store. A line installed for the
   miss of a load or a commit-buffer write, in either cache, also keeps
   snoops of that line waiting on the snoop channel until its first waiter
   completes or is gone, for LOAD_HOLD cycles at most (Interface
   Specification, section 7.1). The woken load replays, and the woken write
   is retried, a few cycles after the install, and a snoop offered right
   after every grant acknowledgement would otherwise take the line before
   that each time, so the access would miss for ever. No access
   waits on a held
   line for ever, because every first waiter completes or is squashed without
   needing the other cache, and two sides that share a line take turns, each
   completing at least one access a turn.
#. A GetS or GetM is not offered while the L2 has not yet taken the answer
   to a snoop of the same line. An L2 that checks a request against the
   answers it has taken then never sees a request from an L1 it still
   lists. This rule came from a top-level simulation, where an invalidation
   cancelled a migration and the new GetS passed the answer. A request that
   is already offered when the snoop is accepted stays offered and unchanged
   until the L2 takes it, as on every valid/ready channel, and the L2 orders
   it after the answer (section 1.3).
#. A line installed for an atomic's miss, and the line of an LR from its
   lookup until its SC, keep snoops of that line waiting on the snoop
   channel, with ready low, for a bounded time (Interface Specification,
   section 7.1). A snoop waiting behind the grant would otherwise take the
   line between the atomic's read and its write every time, and the atomic
   would restart for ever, and a snoop between an LR and its SC would fail
   every SC of a loop. A hold that ends with a snoop of its line waiting
   lets that snoop in before the line is held again, so the second agent
   waits for one hold at most. The atomic's read and write use only the
   data cache, so nothing the atomic needs waits on the held snoop. The
   models leave atomics out, and the rule only delays an acceptance, which
   the message model already allows.
#. A miss with write intent that merges into an MSHR raises the MSHR to
   GetM only while its request is not yet offered. Once a GetS is offered,
   the MSHR keeps the write intent, and a grant in S is followed by a GetM
   for the upgrade (rule 8).

1.3 Rules assumed of the L2
---------------------------

The L1 relies on the L2 behaviour below, which the models implement and the
L2 testbench model must keep.

* Requests are taken in channel order; a request to a busy line waits at the
  head of the channel. A request can leave the L1 before the snoop of its
  line arrives there, so the L2 must hold a request for a line whose snoop
  it has not yet seen answered; rule 9 does not remove this case.
* No snoop is sent for a line between its grant and its grant
  acknowledgement.
* A PutM arrives only while the directory names this L1 as owner. It is
  acknowledged, its data written and the directory entry cleared.
* A clean eviction notice is acknowledged always and clears the directory
  entry.
* After a downgrade the directory moves an owner entry to S and leaves a
  cleared entry cleared, since a PutM started before the snoop reaches the
  L2 ahead of the answer.

1.4 Snoop answers
-----------------

A snoop looks up both caches, the MSHR line buffers and the writeback
buffer. At most one of them holds the line. The table below gives the action
and the answer for each place the line is found.

================== ======================== ============================ =============
Line found in      Invalidate               Downgrade                    Data in answer
================== ======================== ============================ =============
SC or DC, S or E   state to I, load queue   E to S                       no
                   notified
SC or DC, M        state to I, load queue   state to S                   yes
                   notified
migration buffer   migration cancelled, the buffer state to S, the       when M
                   waiter misses again to   migration finishes in S
                   the L2, load queue
                   notified
writeback, PutM    entry kept; sent as a    as for invalidate            yes
unsent             clean notice
writeback, PutM    entry kept, PutM sent    entry kept                   yes
started            whole first
writeback, clean   entry kept, notice       entry kept                   no
                   still sent
nowhere            none                     none                         no
================== ======================== ============================ =============

1.5 Races and their outcome
---------------------------

The outcome where two events meet on one line is given below.

============================================= ================================
Race                                          Outcome
============================================= ================================
snoop and migration read-out                  serialized on the coherence
                                              port; the later one sees the
                                              state the earlier one wrote
snoop and migration install                   serialized on the coherence
                                              port; an invalidation before
                                              the install cancels it
snoop and PutM or clean notice in flight      answered from the writeback
                                              buffer; an unsent PutM becomes
                                              a clean notice
new miss and pending eviction of the line     request held until the
                                              eviction acknowledgement
eviction of a line with an upgrade pending    the line leaves without a
                                              notice; the GetM brings it back
store and port write on the same line         store retries in a later cycle
access from the other side during migration   waits on the MSHR, then misses
                                              and migrates the line back
access from the other side while the line is  refused until the first waiter
held for its first waiter                     completes or is squashed, then
                                              migrates the line back
invalidation while a GetM with the hint is    snoop answered as for an S line;
outstanding (upgrade race)                    the L2 grants M with data
============================================= ================================

2. MHU pipeline
===============

2.1 Model
---------

The pipeline model reaches the tags and states of both caches through one
coherence port. A user holds the port for a read cycle and a write cycle, a
new user starts only after the previous write cycle, and snoops win the port
over the MSHRs. In the write cycle the user compares the tags it read with
the states, which are held in flops, and writes the new states, so every
user sees the states written by the one before. Data moves after the write
cycle: a full line takes two cycles of the data-cache banks or one cycle of
a stack-cache data copy.

==================== ================================================ =========
Port user            Write cycle                                      Data
==================== ================================================ =========
snoop                states of both caches, migration buffer state,   read for
                     load-queue notification                          an M line
MSHR lookup          on a hit in the other cache, source to I, state  read into
                     into the migration buffer                        the buffer
fill compare         victim to the writeback buffer in the state the  none
                     last lookup left
fill install         line state from the migration or fill buffer,    written
                     grant ack sent
==================== ================================================ =========

A fill takes the port twice, for its compare and for its install. Between the
two the line is on the fill port of its cache, where neither the cache nor a
probed buffer holds it, and snoops of other lines take the port. A fill
starts with its compare, and only while no snoop waits for its own write
cycle. A snoop is accepted while fewer than two accepted snoops are
unanswered and the offered line is not on a fill port. The
snoop-response channel starts a message only at a message boundary, and a
ready snoop answer is started before a PutM or clean notice. A victim
reported while a snoop of its line is open waits for that answer.

2.2 Mapping to the RTL
----------------------

Each cache has its own coherence port, which serializes lookups, state
changes and fills of that cache in its pipeline and answers in order. The
MHU keeps the ordering of the model with the rules below.

* A snoop is accepted only in a cycle in which both caches take its lookup,
  so its place in each cache's order is fixed at acceptance.
* The MHU probes its line buffers and the writeback buffer for a snoop only
  once both cache answers are in. Every MSHR lookup issued before the snoop
  has then answered and moved its line into the buffer; one issued after the
  snoop finds the state the snoop left.
* A GetM is formed only after the MSHR has looked up the requesting cache
  itself on its coherence port, with no read and no state change, to set
  the S hint. This lookup is ordered with snoops like any other, and the
  models leave it out because it changes no state.
* A snoop of a held line (rule 10) is not accepted, and the snoop channel
  waits behind it. An install hold starts in the cycle after the install,
  the first cycle in which the grant acknowledgement can be taken.
  The data cache does not choose the held line as a victim either, so an
  eviction cannot take it while snoops are kept off.
* Once two snoop answers have started ahead of a waiting PutM or clean
  notice, no snoop is accepted until an eviction starts. This only delays
  acceptance, so the answer order and the 8-cycle bound of the models are
  unchanged, and it bounds the wait of an eviction while the L2 keeps both
  snoop slots busy (Interface Specification, section 7). The models send a
  waiting eviction at the first boundary without an answer and do not model
  this count.
* A snoop of a line on a fill port is not accepted until the fill has
  installed the line, because the stack cache latches a fill's state when it
  takes the fill and neither cache nor probed buffer holds the line in
  flight. Snoops of other lines are accepted while fills are offered or in
  flight, and their lookups run between the fill's steps. No fill starts
  while a snoop is between acceptance and its probe. A fill port on which a
  line has waited FILL_WAIT cycles holds new snoops off until a fill starts
  (Interface Specification, section 7), so that a stream of snoops cannot
  keep a fill from starting. This only delays acceptance, and
  the models do not model it.
* A victim that reaches the writeback buffer while a snoop of its line is
  unanswered is sent after that answer, so that the L2 sees a downgrade
  before the notice of the S copy it left.

A snoop answer leaves the MHU five or six cycles after acceptance when the
channel is free: the data-cache lookup answers three cycles after
acceptance, the answer is formed in the next cycle and its beats follow. In
top-level simulation with snoops in most cycles and the channel ready 70 %
of the time, the longest answer took 6 counted cycles.

3. Model runs
=============

Both models are written for Rumur and run by run.sh in dv/protocol, which
compiles the generated C with -O2 -mcx16 and fails on any error, on a run
past 300 seconds, and on output without the final result. Idle fields are
undefined. Every run checks the properties below.

=============================== ==============================================
Property                        Check
=============================== ==============================================
exclusivity                     no line valid in both caches
single writer                   an L1 copy in E or M (cache, migration or fill
                                buffer, fill port) excludes any copy of the
                                second agent, and the reverse
data                            every readable copy holds the last written
                                value; every load returns it
order                           a performed load either still holds the last
                                written value at commit or was notified; the
                                L2 takes no clean eviction notice from the L1
                                it lists as owner while that L1 holds data
                                newer than memory
unexpected message              every message a state does not expect stops
                                the run
deadlock                        no state without an enabled rule; from every
                                state a quiescent state is reachable (message
                                model and the one-line pipeline run)
snoop bound                     every snoop is answered within 8 cycles of
                                acceptance, not counting cycles with the
                                channel held not ready
=============================== ==============================================

The pipeline model holds an installed line until its first waiter replays
(rule 8). With WAITER_DELAYS set, the first waiter may be delayed any number
of cycles and a load waiter may be squashed, while the line stays held.

In the pipeline model snoops of other lines take the port between a fill's
compare and its install (section 2.1), and a fill can start while a snoop
of its future victim is looked up but not yet answered. The compare is a
fill's first port use, so a snoop accepted after the fill started is looked
up after the compare, whereas the RTL can look it up first. The message
model sends each snoop answer in a step of its own after the lookup, so
that evictions and requests can meet an open answer. Both models keep a
victim reported while a snoop of its line is open behind that answer. Only
the message model can show the fault this rule prevents. The pipeline model
forms every answer before a later port write can report a victim, and
answers go first on the channel, so the order holds there without the rule.
The pipe_data configuration with VICTIM_AFTER_ANSWER set false finds no
error in 1,431,192 states.

The models do not check the timing figures of snoops beside fills in the
Interface Specification, section 7: the delay of at most 3 cycles that a
snoop adds to a data-cache fill (1 cycle to a stack-cache fill), the limit
of two acceptances in 6 cycles, and the eviction bound counted from the
answer. Their port takes one user at a time, and a fill step or a snoop
lookup holds it for a read and a write cycle.

The runs are listed below with their sizes, as run by run.sh with two
threads on a shared machine. Each run leaves out what the last column names,
so that it finishes within five minutes. The figures come from one full run
of run.sh, with the first-waiter delays in every pipeline run but pipe_data.

============== ============ ======== ===================================================
Run            States       Time (s) Left out
============== ============ ======== ===================================================
msg_one_line   61,506       1        victims at install, request-channel blocking by
                                     another line
msg_two_lines  2,367,733    80       data values, load order, reads of the second agent
                                     (downgrades), replacement evictions other than
                                     victims; one core access in flight at a time
pipe_one_line  2,798        1        victims, two snoops in flight
pipe_data      1,506,712    142      snoop ages; the second agent touches line 0 only;
                                     reachability of quiescence; first-waiter delays
pipe_bound     813,444      85       data values, channel backpressure, evictions by the
                                     second agent, reachability of quiescence
pipe_stall     1,484,884    124      data values, core loads, evictions by the second
                                     agent, reachability of quiescence
============== ============ ======== ===================================================

The longest counted snoop latency was found by rerunning with a tighter
bound. Without backpressure (pipe_bound) it is 6 cycles: the run passes
with the bound set to 6 and fails with 5. With backpressure (pipe_stall) it
is 8 cycles, exactly the bound: the run fails with 7. The full run of
run.sh takes about eight minutes and its nine fault runs about two, with no
run above 210 MB of memory.

The fault runs of the rules for snoops beside fills report the errors
below. In each, one switch of the model is set false. With two threads the
first error found, and the states explored until then, vary from run to
run, so the table gives each error seen in two runs.

================ ============================ =========================================
Run              Switch                       Error reported
================ ============================ =========================================
fault_fill_line  SNOOP_WAITS_FOR_FILL_LINE    single writer, or the second agent read
                                              a stale value
fault_fill_probe FILL_WAITS_FOR_PROBE         single writer
fault_answer     VICTIM_AFTER_ANSWER          clean eviction notice for a line the
                 (message model)              owner holds dirty
================ ============================ =========================================

In the first two a snoop is accepted while its line is on a fill port, or
before its fill starts, and looks it up while it is there. The snoop finds
the line nowhere and the fill installs it afterwards. In fault_answer a
downgrade takes an M line to S, the line is evicted before the answer
leaves, and its clean notice reaches the L2 ahead of the data. The fault
run of rule 6 (fault_store) can also stop at this order check, because the
clean notice that carries away the lost store can reach the L2 before a
stale copy of the line is read.

The models leave out non-cacheable accesses, L2 error responses, more than
one access per line from one side, MSHR and writeback-buffer capacity
limits, and tag aliasing in the DC tag RAM. The load queue is modelled as
one pending load per line, and the commit buffer as a store that waits while
an older load of the line is uncommitted. A load never reads around a
committed store that waits in an MSHR, because the commit buffer forwards
it; the first counterexample of the message model came from leaving this
out and is not a design fault.

3.1 Exclusivity proof
---------------------

Exclusivity is also proved on the MHU RTL with SymbiYosys, in the harness
in dv/formal/exclusivity, around two one-line caches and an L2 that keeps the
rules of section 1.3. The packages are read with two MSHRs, four writeback
entries and one line-address bit, which is every MSHR and writeback entry
that two lines can occupy, and the first-waiter inputs of rule 8 are free.
The property is proved without a bound by k-induction over helper
invariants, and a cover task reaches a migration at cycle 18. The
Wodonga-LSU Verification document, section 3.1, gives the sizes, invariants
and run times.

4. Findings and test cases
==========================

Each counterexample below becomes a directed test of the MHU. P3 was found by
the first run of the pipeline model, whose store interlock covered the
port's own line only. The others are reproduced by ``run.sh BUILD_DIR
faults``, which reverts each rule in turn and checks that the model reports
the counterexample again.

.. list-table::
   :header-rows: 1
   :widths: 6 34 30 30

   * - Id
     - Counterexample
     - Fix
     - Test case
   * - P1
     - A line is evicted clean and its notice is sent. A new load misses on
       the line and its GetS reaches the L2 before the notice, so the L2
       gets a GetS from an L1 its directory still lists. With a PutM the
       late PutM overwrites memory after the line was granted again.
     - Rule 1.
     - Evict a line (M and E cases) with the L2 model holding the
       snoop-response channel not ready, then load the line. The request
       must not appear before the eviction acknowledgement.
   * - P2
     - A store upgrades a line held in S, and its GetM is sent. A fill of
       another line picks the S line as victim and sends a clean notice.
       The grant installs the line in M while its notice is still in the
       writeback buffer, so the line is in a cache and in the buffer at
       once, and the notice then clears the directory entry of the owner.
     - Rule 5.
     - Store to an S line of a set whose other ways are all upgrading or
       busy, then fill the set from another line before the grant. No
       eviction notice of the upgrading line may be sent.
   * - P3
     - A store hits a line in E in the cycle an install evicts that line as
       its victim. The notice is sent clean with the old data and the store
       is lost.
     - Rule 6, covering the victim as well as the installed line.
     - Drain a commit-buffer store to a line in E in the cycle a fill of
       the same set evicts it; repeat with a snoop and with a migration
       read-out of that line. The stored value must reach the L2 or stay in
       the cache.
   * - P4
     - A load performs on a line, the line starts migrating, and an
       invalidation finds it in the migration buffer. Without a load-queue
       notification the load commits a value the second agent has already
       overwritten.
     - Rule 7, for the migration buffer as well as both caches.
     - Load from a line, migrate it to the other side, and invalidate it
       while in the migration buffer before the load commits. The load
       queue must see the notification and replay the load.
   * - P5
     - With the snoop-response channel held not ready, PutMs and a snoop
       answer become ready together. Starting the PutMs first delays the
       answer past 8 counted cycles.
     - Snoop answers first at message boundaries.
     - Two M-line snoops in flight with two PutMs pending and the channel
       held not ready for a few cycles; report the snoop latency against 8.
   * - P6
     - A downgrade finds a dirty victim whose PutM is not yet sent and
       answers with its data. The L2 then lists the line in S and receives
       a PutM from an L1 that is no longer its owner.
     - Rule 3.
     - Downgrade a line whose PutM waits behind a busy snoop-response
       channel; check the answer carries the data and the entry leaves as
       a clean notice.
   * - P7
     - Found in top-level simulation, not by the models, whose L2 holds a
       request while a snoop of its line is open. An invalidation cancels
       a migration, and the new GetS reaches an L2 that has not yet taken
       the answer and still lists the line in S.
     - Rule 9.
     - Invalidate a line held in a migration buffer with the
       snoop-response channel held not ready; the GetS must follow the
       accepted answer.

Protocol models
===============

We model-check the coherence protocol with rumur before its RTL is written.
The message-level model lives in ``model/gha_protocol.m``, the cycle-level
model of the home pipeline in ``model/gha_pipeline.m``, and the far atomics
and cache stashing have message-level models of their own in
``model/gha_atomics.m`` and ``model/gha_stash.m``. ``make model``
builds every model into ``$(BUILD_DIR)/model``, compiles the generated C with
``-O2 -mcx16``, runs it with one thread a core and fails on any assertion,
invariant, error statement, unreached cover, deadlock or missing rumur. It is
not part of CI.

Message-level model
-------------------

Three caches share two lines, and the snoop filter has a single way, so the two
lines compete for it and every miss of one line must recall the other. Each
line has its own arrival-ordered queue at the home. Only the queue head works
on the line, and its transaction is followed message by message: snoops, the
snoop responses (with their data), Comp and CompData with AckCnt, FwdData from
the owner straight to the requester, InvAck from each sharer straight to the
requester, and CompAck. Every channel is unordered, so any message can overtake
any other. A message that the receiver does not expect in its current state
stops the run with an error.

The caches issue every request of the protocol: ReadShared, ReadUnique,
Upgrade, WriteBack, Evict, WriteUniqueFull, WriteUniquePtl, CleanShared and
CleanInvalid. They store in E or M, drop S lines silently, and keep an eviction
buffer that answers snoops until the home answers the WriteBack or Evict. Once
a buffer has answered a snoop, the line counts as invalid there.

The home serves every flow of the protocol table, with the forward, invalidate, stale
WriteBack and upgrade conversion cases, the partial-write merge, and the victim
recall. A miss that finds the way taken reserves it, and the recall either
starts at once (victim line idle) or is linked directly behind the head of the
victim's queue. Its CompData waits until the recall has written the new entry.

Data is one byte with two values, written by stores and by the WriteUnique
requests. A partial write either covers the byte or not, so a merge that takes
the byte from the wrong source shows up as a wrong value. A ghost copy of the
last written value is kept for each line. A WriteUnique takes its place in
the write order when the home completes it, because no cache can read the line
between the memory write and that point.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - check
     - how
   * - single writer
     - invariant: M or E excludes every other valid copy, and at most one O
   * - data
     - invariant: every valid copy holds the last written value, so every read
       returns it
   * - inclusion
     - invariant: every valid copy has its presence bit set, and a recorded
       owner has its bit
   * - arrival order
     - each queued request counts the older requests still waiting, and must
       count none when it starts
   * - no unexpected message
     - error statements in every receive rule
   * - deadlock
     - rumur deadlock detection, and an invariant that some message is in
       flight while any request is open (every message can always be taken,
       so nothing else can move a transaction on)
   * - reachability
     - covers: recall behind a busy victim queue, recall that finds its victim
       gone, stale WriteBack, WriteBack buffer answering SnpFwdShared, Evict
       buffer answering SnpFwdUnique, Upgrade after invalidation, AckCnt of
       zero, InvAck ahead of Comp, partial write over dirty owner data, three
       requests waiting on one line

Size and results
~~~~~~~~~~~~~~~~

Two configurations run from the same file. The one-line run is made by
``make model`` from the same source with three open requests instead of two.

.. list-table::
   :header-rows: 1

   * - run
     - caches, lines, ways
     - open requests
     - states
     - time
   * - ``gha_protocol``
     - 3, 2, 1
     - 2
     - 1,590,420
     - 39 s
   * - ``gha_protocol_one_line``
     - 3, 1, 1
     - 3
     - 936,986
     - 9 s

The times were measured by ``make model`` on an 8-core machine, without the
compile step (about a minute for both). After the pipeline run was cut to one set,
the whole ``make model``, compiles included, took 4 min 36 s with two
threads (``RUMUR="rumur --threads 2"``) at a load average of 5 to 7. Its
runs took 149 s, 38 s and 12 s. "Open" counts the requests that
caches have sent and not yet seen completed. A read that has sent its CompAck
no longer counts, so a queue can still hold a head and two waiting requests in
the two-line run.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* Two lines with three open requests. This run did not finish within five
  minutes (more than 19 million states), so three-way collisions are checked on
  one line only, where no recall can occur.
* SnpRespData travels with its SnpResp, WrData is folded into the DBIDResp, and
  the Comp of an eviction, a clean or a write (and CompStale) reaches the cache
  at once. The home has ordered the line before any of these, so no snoop can
  meet them. The testbench must still drive SnpResp and SnpRespData in both
  orders.
* Memory is atomic, so AXI timing, read limits and the B response are not
  modelled. Trackers, credits, QoS, ingress and the pipeline timing are not
  modelled here (see the pipeline model).
* Uncorrectable entries, domain exit, memory errors and poison, and the error
  response to a read from the recorded owner.
* WriteUnique and the clean requests are issued from I only.
* A drain property (from every state, a state with no open request and empty
  queues is reachable) was run once with rumur's ``liveness`` and passed in
  both configurations (278 s and 60 s). ``make model`` leaves it out to stay
  within five minutes.

Decisions for the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model settles these points, and the RTL must follow them.

1. The dataless Comp of an Upgrade grants M. The invalidated holders may
   include the O owner, whose dirty data then lives only in the requester's
   copy.
2. The final op of a forwarded read (ReadShared or ReadUnique to an owner) is
   issued on the last of CompAck and the owner's SnpResp with its data, in
   either order. A handoff op issued on CompAck alone is wrong.
3. The final entry of a forwarded ReadShared and of a CleanShared follows the
   owner's SnpResp. Kept state I clears the owner's bit, and then the
   passed-dirty flag makes the requester the owner (otherwise no owner). Kept
   state O or S leaves the bit.
4. An entry whose presence vector becomes empty is freed. A reservation on
   its way is kept.
5. The recall of a busy victim is linked into the victim's queue by the
   miss's own decision, in the cycle that reserves the way (pipeline decision
   1 below). A reserved way is never taken by another miss, even after the
   victim's own queue head has freed it. The recall then sends no snoop and writes the
   waiting miss's entry (presence the requester, owner the requester), clears
   the reservation, and only then does the miss's CompData leave, granting E.
6. An Upgrade whose requester has no presence bit (or whose line has no
   entry) is served as ReadUnique with CompData.
7. A requester with an Upgrade outstanding keeps its S or O copy until the
   Comp, unless a snoop invalidates it. It never drops it silently.
8. A transaction receives dirty data from at most one cache. A second
   SnpRespData is a protocol error.
9. A requester counts InvAcks that arrive before the Comp and compares them
   with AckCnt when it arrives. More InvAcks than AckCnt is a protocol error.
10. The partial-write merge puts the requester's strobed bytes over the
    owner's SnpRespData when the owner sent data, and over memory otherwise.
11. A forwarding snoop that finds neither a copy nor an unanswered eviction
    buffer is a protocol error. The model never reaches it, and it never sends
    a second snoop to a buffer that has answered one, because every flow that
    takes an answer from a buffer clears that cache's bit.

Counterexamples
~~~~~~~~~~~~~~~

With the Upgrade grant changed from E to M (decision 1), the protocol passes
both runs. Every point above was checked by changing one rule of the model and
letting rumur find the failure. The scenarios below are those
traces, shortened to the steps that matter, and each is replayed by a directed
test in ``dv/tests/cases``, named with its scenario. C0, C1 and C2 are caches
and L is the line.

**Upgrade granting E loses a write (decision 1).**

1. C1 reads L (E) and stores, so C1 holds L in M. C1 sends WriteBack.
2. C0's ReadShared reaches the home first. SnpFwdShared to C1 is answered from
   its WriteBack buffer, and C0 gets L in O with the dirty data.
3. C0 sends Upgrade. No other holder is left, so the Comp has AckCnt 0.
4. Had the Comp granted E, C0 could Evict L without data. The stale WriteBack
   of C1 gets CompStale, and C2's ReadShared then reads the old value from
   memory. With the grant M, C0 must write L back.

Directed test: ``upgrade_grant_m``.

**WriteBack buffer forwarding a clean copy (review finding 1).**

1. C1 holds L in M and sends WriteBack. C0 and C2 send ReadShared.
2. C0's ReadShared is served first. C1 answers SnpFwdShared from its buffer.
3. Had FwdData granted S, the home would record no owner. C1's WriteBack gets
   CompStale, C0 drops its S copy, and C2's ReadShared reads the old value from
   memory. With the grant O, C0 becomes the owner and must write the line back.

Directed test: ``wb_buffer_grants_o``.

**Silent drop during an Upgrade (decision 7).**

1. C1 reads L (E). C2's CleanShared turns it into S.
2. C1 sends Upgrade and drops L silently.
3. C1's bit is still set, so the home answers with a dataless Comp, and C1
   has no data to complete with. The testbench cache must never do this, and
   the home cannot detect it.

Directed test: ``upgrade_keeps_copy``, which checks the dataless Comp that
grants M and the requester completing with its own copy.

**Final op issued on CompAck alone (decision 2).**

1. C1 reads L (E). C2 sends ReadShared, and the home sends SnpFwdShared to C1
   and Comp to C2.
2. C1 sends FwdData to C2 and SnpResp to the home. The SnpResp is slow.
3. C2 completes and sends CompAck, which reaches the home first.
4. Had the home closed the transaction on CompAck, C1's SnpResp would find an
   idle tracker (and an owner answering from a WriteBack buffer would keep its
   bit). The home must wait for both.

Directed test: ``final_op_both_answers``.

**Line queue depth (model sizing).** The first run stopped on a queue overflow
with four entries a line. A line can hold a WriteBack head still waiting for
its WrData, a new request from the same cache, requests from the two other
caches and a recall, so five entries. The RTL links the queue through the
trackers and has no such limit, and the directed test ``line_queue_depth``
replays the case: C0 writes L back, sends a new ReadShared for L at once after
DBIDResp, C1 and C2 send requests for L, and a miss on another line of the set
recalls L.

Linking the recall at the tail of the victim's queue instead of behind its
head also passes at this size. The placement behind the head is kept because it
bounds the miss's wait by one transaction.

Pipeline model
--------------

The second model follows the home pipeline cycle by cycle. One rule is the
clock edge, and the other rules choose what arrives at the ports before it:
requests, CompAck of a waiting read, and the snoop responses of a recall or a
CleanInvalid. Snoops and data are not modelled, only the presence bits that
they change.

Three requesters share two sets in one bank. Set 0 holds lines 0 and 1 in a
single way, and set 1 holds line 2, so set 0 sees victim recalls while set 1
only competes for the bank. Each requester has one credit and its own
reserved tracker (trackers 0 to 2), and tracker 3 recalls the victims of set
0. A requester reads, sends CleanInvalid for a line it does not hold, or
evicts a line it holds.

The model contains the stage table (S1 pick, S2 allocation with the RAM read
and address compare, S3 reduction and chain append, S5 decision, S6 row
write) and the op sources in priority order (handoff and finalize, wake,
back-invalidation, new requests, oldest first among eligible ingress heads).
The pick judges every candidate on the registers of its cycle against two
stalls only: the bank slots (read at S2, write four cycles later) and the set
interlock (no issue while a non-bubble op of the set sits in S2 to S5). The
S6 write of an older op of the set is kept apart from a new op's S2 read by
the bank slot, as in the RTL. A new
request that matches a live tracker at S3 is linked behind the tail of that
line's chain, gives back its write slot and leaves the interlock from the next
cycle. CompAck can issue its handoff or finalize op in the cycle it arrives. A
tracker closes after the S6 write of the op that ended it (or on a CompAck
with nothing left to write and no successor), which takes it out of the
compare, and is freed one cycle later, when it wakes its successor.

Victim choice follows the busy-way rule of the interface specification
(section Victim recall), not knowledge of the chains. Every tracker carries a
way flag. A read sets it at its decision (its line's way, the free way it
takes, or the victim way it reserves), an Evict or CleanInvalid sets it when
its line is in the way, a recall has it from allocation, and a successor woken
by a free takes its predecessor's flag when it has none. S3 samples, from the
registers of its cycle, whether any allocated tracker of the op's set holds
the way (a miss waiting for its fill does not count, its way is reserved),
and the S5 decision uses that sample. A miss whose victim way is busy links
the recall behind the head of the victim's chain, or wakes it at once when the
victim line has no live chain left.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - check
     - how
   * - no stale entry
     - every row write marks the in-flight ops of its set that have already
       read it, and an op that decides with a marked row stops the run
   * - bank
     - a RAM read and a row write never fall in one cycle
   * - woken exactly once
     - a chain member starts once, a free never wakes a started member, and no
       tracker is freed without having started
   * - one head per chain
     - invariant over started, live trackers, plus one tail, and one
       predecessor for every chain member
   * - arrival order
     - each request counts the older same-line requests that have not started
       and must count none when it starts
   * - inclusion
     - invariant: a line a requester holds has its presence bit in the RAM on
       every cycle (grants leave after the S6 write that sets the bit)
   * - nothing lost or duplicated
     - invariant: an open request sits in exactly one of its ingress buffer and
       its tracker
   * - deadlock
     - rumur deadlock detection, and a ``liveness`` property that from every
       state a state with every request finished is reachable
   * - reachability
     - covers: append in the tail's closing cycle, compare skipping a closing
       tracker, third member of one chain, handoff to a recall, handoff that
       also ends its successor, wake op, recall started by the miss, recall
       linked ahead of a waiting request, recall of a busy way woken at once,
       recall that finds its victim gone, ops of both sets in flight

Size and results
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - run
     - requesters, sets, banks, trackers
     - lines
   * - ``gha_pipeline``
     - 3, 2, 1, 4
     - 3
   * - ``gha_pipeline_one_set``
     - 3, 1, 1, 4
     - 2

The model passes with no error, every cover reached. ``make model`` runs it
with set 0 alone (``gha_pipeline_one_set``), and ``make model-full`` runs it
whole. Line 2 and the cover of ops of both sets are taken out by ``sed``, so
set 1 stays empty.

Every run was timed once with ``/usr/bin/time``, built with two threads
(``rumur --threads 2``) on an 8-core machine that other jobs kept busy, with
a load average of 9 to 56. CPU time is user time summed over both threads.

.. list-table::
   :header-rows: 1

   * - run
     - states
     - time
     - CPU time
   * - ``gha_pipeline`` (whole, with liveness)
     - 5,067,208
     - 8 min 45 s
     - 472 s
   * - ``gha_pipeline`` without the liveness pass
     - 5,067,208
     - 6 min 37 s
     - 310 s
   * - ``gha_pipeline_one_set`` (with liveness)
     - 237,721
     - 33 s
     - 20 s

The search of the whole model takes more than five minutes of CPU time even
without the single-threaded liveness pass, so it stays out of ``make model``.
With set 0 alone the model keeps every rule, check and cover except the
one on both sets, and its liveness pass too.

The message-level runs took 6 min 12 s (284 s CPU) for ``gha_protocol`` and
1 min 36 s (80 s CPU) for ``gha_protocol_one_line`` in the same set of runs, at a
load average of 23 to 56. Their CPU time is below five minutes, so they are
left whole. The times in the table of that section were measured by
``make model`` with one thread a core.

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Retry and walk ops. A miss never waits for a recall tracker or a way here,
  because set 0 has its own recall tracker and only one way to reserve.
* The shared tracker pool and multiple credits a requester.
* S4 as a separate step. The busy sample is taken at S3 and used at S5, as in
  the RTL, but the victim choice itself is trivial with one way.
* Four banks, sixteen ways, ECC and wildcard ways, domain exit, and the
  message content of the flows (see the message-level model).
* The five-cycle handoff budget is not checked.
* In ``make model``, set 1 and line 2. Ops of two sets never meet in the
  bank there, so a bank slot taken by the other set and a row write of set 1
  next to a read of set 0 are checked only by ``make model-full``.

Pipeline decisions for the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. The recall of a busy victim is linked directly behind the first live member
   of the victim's chain by the miss's own S5, in the cycle that reserves the
   way, and the recall tracker joins the address match then. It is not linked
   by a later back-invalidation op through S2 and S3 (see the first
   counterexample below).
2. The first live member of a chain is the live tracker of the line that no
   live tracker points to. A closing predecessor does not count.
3. Close is registered. A tracker closed in cycle c is out of the S2 compare
   from cycle c+1, is freed in cycle c+2, and wakes the successor linked by
   S3 up to and including cycle c+1.
4. A handoff op chooses between handoff and finalize at its S5, from the
   successor link at that time. A CompAck that finds neither a successor nor a
   write left closes the tracker without an op, and its free wakes any
   successor linked by then.
5. One handoff op can end two trackers, the head and a successor whose own
   decision completes it (an Evict, or a recall that finds its victim gone).
   Both close after the op's S6 write.
6. A CompData or FwdData grant leaves after the S6 write that sets the
   requester's presence bit.
7. An appended request stops blocking its set from the cycle after its S3 and
   gives its S6 bank slot back at S3.
8. Victims are judged busy by the busy-way rule alone, sampled at S3. Every
   request that is decided with its line in a way holds that way, hits
   included, until its tracker is freed (see the first counterexample below).

Pipeline counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~

**Hit without a busy way (fault, fixed by the busy-way rule).** The RTL first
marked a way busy only for a miss, so a request whose line hit held no way.
With the model's flags set the same way, rumur fails "one head per chain" in
21 steps.

1. R1 reads line 0, a miss that takes the free way of set 0. R2 sends
   CleanInvalid for line 0, and R0 reads line 2 in the other set.
2. R1's CompAck closes its tracker, and R2's CleanInvalid is decided next. It
   hits line 0 and snoops R1, but holds no way.
3. R1 reads line 1. The way holds line 0, the S3 sample sees no holder, so
   the miss starts the recall of line 0 at once, beside the CleanInvalid.
   Both are live heads of line 0 and both snoop it.

In the RTL the same case let a recall remove a line while its head was still
serving it (random_recall, seed 37, both builds). A directed test of the three
steps is not written yet.

**Recall linked by a back-invalidation op (fault, fixed by decision 1).** The
first version of the model linked a busy victim's recall into its chain with a
separate back-invalidation op through S2 and S3. rumur found this deadlock.

1. R0 reads line 0 (a miss that takes the free way of set 0). R1 sends
   CleanInvalid for line 0 and R2 a read of line 0, and both are linked
   behind R0.
2. R0's CompAck hands the line to R1's CleanInvalid, which snoops R0.
3. R0 reads line 1. The way holds line 0, whose chain is busy, so the miss
   reserves the way and queues the back-invalidation op.
4. The snoop responses of the CleanInvalid arrive, and its finalize op wins
   the pick over the back-invalidation op. It frees the entry of line 0 and
   hands off to R2's read, because the recall is not linked yet.
5. R2's read misses and finds the only way reserved. It can only wait for the
   reservation, whose recall would be linked behind R2 itself, so neither
   moves.

The directed test ``recall_behind_head`` reproduces steps 1 to 4 with
requester 3 keeping the bank busy and checks that the recall is served before
R2.

**Single-step close (review finding 3).** Freeing a tracker in the cycle it
closes, as a single step, fails in ten cycles.

1. R0 reads line 0 and becomes the head with nothing left to write.
2. R1's read of line 0 issues, and its S2 compare sees R0 live.
3. R0's CompAck arrives in that cycle. R0 has no successor, so it closes and
   is freed at once.
4. R1's S3 links itself behind a freed tracker, and nothing ever wakes it.

The directed test ``compack_same_cycle`` sweeps the CompAck against the new
request over every offset from S1 to S6.

Atomics model
-------------

The far atomics have their own message-level model, so that the protocol
model keeps its size. Three caches share
one line, which the home serves in arrival order as in the protocol model.
Each cache can have one AtomicLoad ADD open, sent in any state of its line and
beside its own plain request, but not beside its own WriteBack or Evict. The
plain requests are ReadShared, Upgrade, WriteBack and Evict, an Upgrade that
lost its copy becomes a ReadUnique, and a cache may drop an S line silently.

The home follows the atomic flows of the interface specification. An atomic
gets its DBIDResp when it arrives, wherever it waits in the queue, and its
operand then travels to the home on its own and may be poisoned. When the
atomic starts it reads memory and sends SnpInv to the sharers and SnpCleanInv
to the owner, the requester included, all answered to the home. It executes
once its operand, the read and every snoop answer are in, and the entry is
removed when the last answer arrives. After executing, a member whose
successor is an atomic passes the line (value, poison and origin) to it, and
the successor executes as soon as its own operand is in. Otherwise the member
writes the line to memory and the queue moves on after the B, and a line from
a failed read is not written at all.

The atomic's memory read and write are messages in flight, and the read
answers either with the data or with an error, which poisons the line. The
plain flows read and write memory at once, and they assert that no access of
an atomic is in flight, so the rule of one memory access a line is checked.
The data is a 2-bit counter. An atomic adds 1 and a store adds 2 (a cache
stores once, when it turns E into M). A ghost copy of the last written value
follows every store and every applied atomic.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - check
     - how
   * - single writer, data, inclusion
     - the invariants of the protocol model, on the one line
   * - old value
     - assertion: the line an atomic executes on holds the last written value,
       unless it is poisoned, so every old value returned is the value left by
       the write before it in the line's order
   * - exactly once
     - the completion closes the cache's atomic, and a second execution finds
       none and stops the run with an error. Deadlock detection shows that
       every open atomic can still execute.
   * - errors
     - a poisoned operand or line leaves the value unchanged (the data checks
       see any change), and the home must execute with the operand that the
       requester sent
   * - no copy left
     - assertion: no cache holds the line, and no eviction buffer can still
       answer for it, when an atomic executes
   * - memory
     - assertion: at most one memory access of the line in flight, and an
       invariant that memory holds the last write whenever no request is open,
       no memory write is in flight and no cache or buffer holds dirty data
   * - arrival order
     - each queued request counts the older requests still waiting, and must
       count none when it starts, passed members included
   * - no unexpected message
     - error statements in every receive rule, among them WrData, read data
       and B that no tracker expects
   * - deadlock
     - rumur deadlock detection, and the invariant that some message or memory
       access is in flight while any request is open
   * - reachability
     - covers: three atomics waiting on the line, third member of a run taking
       the line, poisoned operand passing a dirty owner line, failed read passed
       along a run, atomic from the recorded owner, dirty owner with an atomic
       of its own answering SnpCleanInv, WriteBack buffer answering an atomic,
       stale WriteBack, Upgrade whose copy an atomic took, atomic arriving while
       a run writes memory, owner data and a sharer's answer arriving after the
       read and the operand

Size and results
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - run
     - caches, lines
     - open requests
     - states
     - rules fired
     - time
   * - ``gha_atomics``
     - 3, 1
     - 3, at most 1 plain
     - 4,226,584
     - 19,237,972
     - 216 s

The model passes with no error, every cover reached. The time is that of the
``make model`` run, with one thread a core on an 8-core machine at a load
average of 70 to 90. That whole ``make model`` took 9 min 56 s and 579 s of
CPU time, compiles included, and the other three runs took 215 s, 57 s and
21 s in it. An earlier search of the same model with four threads
(``rumur --threads 4``) took 215 s and 191 s of CPU time, so the model stays
within five minutes of CPU time.

What the atomics model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* At most one plain request is open at a time. A first version without this
  limit, and with AtomicStore beside AtomicLoad, was stopped after five
  minutes with more than 6 million states and the queue still growing. The
  races of plain requests among themselves are checked by the protocol
  model.
* One line, so there is no victim recall and no exit walk. The recall that
  must be ordered before the pass (review finding 19) is left to the
  directed test and the chain checker.
* Trackers and the order in which the members of a run close and free (review
  finding 15) are not modelled. The chain checker and its proofs cover them.
* One operation (AtomicLoad ADD of 1). AtomicStore, AtomicSwap,
  AtomicCompare, the other operations and sizes, malformed atomics and the
  ALU are left to the unit and directed tests.
* The DBIDResp and the completion reach the requester at once. The old value
  is checked at execution, where it is taken from the line, rather than in the
  completion.
* Poisoned SnpRespData, uncorrectable entries, domain exit and AXI write
  errors. Memory read errors and poisoned operands are modelled.
* WriteUnique and the clean requests. ReadUnique is reached only through an
  Upgrade that lost its copy, and a cache writes its line once.

Decisions for the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The atomics model settles these points, and the RTL must follow them.

1. An atomic executes only when its operand, both read beats and every snoop
   answer sent to the home are in. A member that took a passed line waits
   for its operand alone.
2. The owner's dirty data replaces the memory data whatever the read
   returned, so a failed read under owner data poisons nothing. A line from a
   failed read is poisoned, passed on as it is, and never written to memory.
3. Only the member that ends a run writes memory. A member that passes the
   line writes nothing, whatever its errors.
4. The entry is removed when the last snoop answer arrives, before the atomic
   can execute, and no cache holds the line from then on.
5. An atomic from the recorded owner is served by the owner flow with X = R.
6. An atomic gets its DBIDResp on arrival, and its tracker never ends before
   its operand has arrived.
7. A requester may send an atomic in any state and beside its own read or
   Upgrade. An Upgrade behind the requester's own atomic finds its copy gone
   and is served as a ReadUnique with data.
8. A WriteBack that crosses an atomic's SnpCleanInv answers from its buffer
   with the dirty data, and the WriteBack then gets CompStale.

Counterexamples
~~~~~~~~~~~~~~~

With the flows above the model passes. Each of the faults below is put into
a copy of the model by ``model/atomics_faults.py``, and ``make model-faults``
requires rumur to fail every copy with the message given here. It caught all
six in 9 min 10 s (100 s of CPU time, compiles included) at the load of the
``make model`` run above. The traces are
shortened to the steps that matter, and each names the directed test in
``dv/tests/cases`` that replays it. C0, C1 and C2 are caches.

**Sharer answer not awaited (review finding 14).** The atomic waits for the
owner's answer and its read, but not for the sharers.

1. C1 reads the line and gets E. C0's ReadShared is forwarded to C1, so C1
   holds O and C0 holds S.
2. C2's AtomicLoad gets its DBIDResp while C0's read is still open, and its
   operand arrives.
3. The atomic sends SnpCleanInv to C1 and SnpInv to C0. C1 answers and the
   read returns.
4. The atomic executes while C0 still holds its S copy ("an atomic executes
   while a cache holds the line").

Directed test: ``atomic_slow_sharer``.

**Owner answer not awaited (review finding 14).** The atomic executes as soon
as its read and operand are in.

1. C1 reads the line and gets E. C0's AtomicLoad waits behind it, and its
   operand arrives.
2. C1 sends CompAck, and the atomic sends SnpCleanInv to C1 and reads memory.
3. The read returns and the atomic executes on the memory value while C1
   still holds E. C1 can now turn M, and its dirty data would overwrite the
   result (invariant "every copy holds the last write").

Directed test: ``atomic_e_owner_writes``.

**Passing member writes memory (review finding 16).** A member that passes an
owner's line also writes it to memory.

1. C1 reads the line (E) and stores, so it holds M. C0 and C2 send
   AtomicLoad, and both operands arrive.
2. C0's atomic sends SnpCleanInv to C1, which answers with its dirty data.
3. C0 executes on C1's data, writes that line to memory and passes the new
   line to C2, which executes at once and writes its own result while the
   first write is still in flight ("two memory accesses of one line in
   flight").

Directed test: ``atomic_poison_dirty_run``, with C0's operand poisoned as in
the review.

**Execution ahead of the read (review finding 16).** The atomic executes on
the owner's data without waiting for its memory read.

1. C1 reads the line (E) and stores. C0 sends AtomicLoad, and its operand
   arrives.
2. C0's atomic sends SnpCleanInv to C1 and reads memory. C1 answers with its
   dirty data.
3. C0 executes and writes the line to memory while its read is still in
   flight ("two memory accesses of one line in flight"). In the RTL the late
   R beats would land in the tracker's next holder.

Directed test: ``atomic_pass_slow_r``.

**Atomic from the owner refused (review finding 17).** An atomic that finds its
own requester recorded as owner is refused and ends at once.

1. C1 sends ReadShared and then AtomicLoad for the same line.
2. The ReadShared is served (E), and the atomic gets its DBIDResp.
3. After C1's CompAck the atomic finds C1 as owner, is refused and ends.
4. C1's operand arrives for no atomic ("WrData that no atomic expects").

Directed tests: ``atomic_from_owner``, and ``atomic_after_upgrade`` for the
same case reached through an Upgrade.

**Failed read written to memory.** The run writes a line that came from a
failed read.

1. C1 sends AtomicLoad, and its operand arrives.
2. The memory read fails, and the atomic answers with err DATA.
3. With no successor, the atomic writes the line it never had, and memory no
   longer holds the last write (invariant "memory holds the last write when
   the line is at rest").

Directed test: ``atomic_errors``, whose run of two atomics on a failed read
checks that every member gets err DATA and that no AW is sent.

Stash model
-----------

Cache stashing has a message-level model of its own in ``model/gha_stash.m``,
built from the protocol model in the same way as the atomics model. Three
caches share two lines and a snoop filter of one way, so a stash into a line
with no entry must recall the other line. Line 0 takes every request of the
model. Line 1 is only read with ReadShared and evicted, one request at a time,
which is enough for it to hold the way that a stash must recall, and for a miss
on it to recall line 0 while a stash of line 0 is still live.

The requests on line 0 are ReadShared, Upgrade (which becomes a ReadUnique when
its copy is gone), WriteBack, Evict, WriteUniqueFull, WriteUniquePtl,
StashOnceShared and StashOnceUnique. Every write names a stash target T. A write
that names its own requester is the write without a stash, because the home
drops such a stash and serves a plain WriteUnique. A StashOnce is sent from I and
names another cache. A cache stores once, when it turns E into M, and every
write stores the value that the line did not hold when the write was sent, so a
stale copy always shows as a wrong value.

The home follows the stash flows. A write sends its own row of snoops at its
decision. When that row does not snoop T, SnpStashUnique goes to T in the same
job, and otherwise it goes once T has answered the write's snoop. A StashOnce is
answered with Comp at once and is dropped when the line has an owner or T's bit
is set. Otherwise it sends SnpStashShared or SnpStashUnique to T and reads
memory, and a StashOnceUnique also invalidates every holder with acks to the
home. T's part is handled like a read miss from T. Its bit is set at the
decision, in a way of its own when the line has no entry, and a full set first
recalls the victim exactly as for a read (at once, or linked behind the head of
the victim's queue).

A target answers every stash snoop at once. It may pull (SnpRespPull) only when
it holds no copy, has no request of its own for the line outstanding and has not
pulled already. It may always decline (SnpResp), which also stands for a target
without a buffer and for one that is going offline. From the pull until its
CompAck the target sends no request for the line, and a snoop of the line that
reaches it then stops the run.

The memory accesses of the stash flows are messages in flight: the read of a
StashOnce or of a WriteUniquePtl, and the write of every WriteUnique with its B.
The plain flows read and write memory at once and assert that no access of the
line is in flight, so a request started before the B of a write is caught. A
write takes its place in the write order when its line is whole and every answer
of its own snoops is in. From that point no cache can read the old value, and
memory is written with the merged line. T's CompData leaves once T has pulled,
the line is whole and T's entry has been written, without waiting for the B. The
writer's Comp leaves with the B. The final op (the final entry and the start of
the line's next request) waits for T's answer, T's CompAck after a pull, the
last read data and B, and T's entry write.

After a pull the final entry is P = {T} with owner T for an E grant, and P + T
for an S grant. After a decline T's bit is cleared, which removes the entry of a
write or of a StashOnceUnique, whose holders have all been invalidated.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - check
     - how
   * - single writer
     - invariant: M or E excludes every other valid copy, and at most one O
   * - data
     - invariant: every valid copy holds the last written value, so every read
       and every stashed line returns it. A second invariant asks that memory
       holds the last write whenever the line is at rest.
   * - own write
     - invariant: a cache with a WriteUnique of its own outstanding holds no
       copy, or its core could read a value older than its own store
   * - inclusion
     - invariant: every valid copy has its presence bit set, and a recorded
       owner has its bit
   * - memory
     - assertion: at most one memory access of a line in flight, and read data
       or a B that no tracker waits for is an error
   * - stash offers
     - error statements: a stash snoop reaches a cache that holds the line or an
       eviction buffer that can still answer, a stash snoop goes to a target
       that still owes the tracker an answer, a SnpRespPull answers another
       snoop, a stash CompData reaches a cache that did not pull, a snoop of
       the line reaches a target between its pull and its CompAck, a CompAck
       comes from neither the requester nor a target that was sent its data
   * - arrival order
     - each queued request counts the older requests still waiting, and must
       count none when it starts
   * - no unexpected message
     - error statements in every receive rule
   * - deadlock
     - rumur deadlock detection, and an invariant that some message or memory
       access is in flight while any request, stash or pull is open
   * - reachability
     - covers: stash snoop held for T's answer to the write, stash answer
       before the write's own answers, T declining with its own write, read,
       WriteBack or Evict outstanding, T's own request waiting behind its
       stash, stash data before the write's B, T's CompAck before the write's
       B, writer's Comp before the stash answer and while T still owes its
       CompAck, decline of a stash that waits for a recall, stash recall
       linked behind a busy victim chain, recall that finds its victim gone,
       drops for an owner, a present target and a target that is the
       requester, StashOnceShared granted S, partial write keeping the owner's
       dirty byte

Size and results
~~~~~~~~~~~~~~~~

``make model`` runs the stash model with the others, and ``make model-stash``
runs it alone. "Open" counts the requests that caches have sent and not yet seen
completed, and a stash whose request has been answered counts until its tracker
ends.

.. list-table::
   :header-rows: 1

   * - run
     - caches, lines, ways
     - open requests
     - states
     - rules fired
     - time
   * - ``gha_stash``
     - 3, 2, 1
     - 2, at most 1 on line 1
     - 1,624,630
     - 5,896,235
     - 193 s

The model passes with no error, every cover reached. The time is that of
``make model-stash`` with two threads (``RUMUR="rumur --threads 2"``) on an
8-core machine at a load average of about 20. The whole target took 257 s and
407 s of CPU time, compiles included. An earlier search of the same rules (one
cover fewer), timed alone, took 235 s and 358 s of CPU time at a load average of
about 21, so the search stays within five minutes of wall time but not of CPU
time at that load. In a whole ``make model`` with two threads, which passed in
12 min 55 s (1,225 s of CPU time, compiles included) at a load average of 15 to
25, the stash search took 172 s.

What the stash model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A first version with line 1 taking every request, WriteUniquePtl with and
  without the requester's byte, StashOnce from any state and stores in M as
  well as E had more than 3.2 million states and was stopped after six
  minutes. A version with two requests open on line 1 and the silent drop of S
  lines passed (2,394,646 states, 413 s with two threads), which is past five
  minutes, so the model was cut to the form above.
* The silent drop of an S line. A bit without a copy makes the home snoop T or
  drop a StashOnce exactly as a bit with a copy does.
* A WriteUniquePtl always misses the modelled byte, so the merge of the
  requester's bytes over an owner's data is left to the protocol model, which
  checks it for the plain WriteUniquePtl. Here the byte comes from the owner's
  dirty data or from the memory read.
* Atomics, CleanShared and CleanInvalid. T's own requests are ReadShared,
  Upgrade, ReadUnique through an Upgrade, WriteBack, Evict, WriteUnique and
  StashOnce, and requester rule 8 treats every opcode alike.
* Wildcard ways and forced broadcast. The write's own row reaches T only through
  T's bit here, which exercises the same rule that a job sends a target one
  snoop at most.
* Domain exit, the stash enable, a target that is offline or beyond the
  requester count. They all drop the stash at the decision, which the model
  covers with a target that is the requester.
* Memory errors and poison, AXI write errors, and the read failure of a
  WriteUniquePtl with a stash under an owner.
* The memory write of a WriteUnique starts only once the write is ordered. An
  AW sent earlier, with snoop answers still to come, is not modelled.
* Trackers, credits, the snoop unit's jobs, egress sizing and all timing. The
  snoop bypass and the 4-cycle CompData budget are not modelled.
* WrData is folded into the DBIDResp, and the Comp of a StashOnce, an eviction
  or a write reaches the cache at once.

Decisions for the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stash model settles these points, and the RTL must follow them.

1. A stashing write takes its place in the write order when its line is whole
   (WrData, and the owner's data or the read data for a WriteUniquePtl) and
   every answer of its own snoops is in. Memory is written from that line, and
   T's CompData may leave from then on, before the B.
2. The home tells T's two answers apart by order alone. T owes at most one
   answer at a time, because the stash snoop goes only after T has answered
   the write's own snoop. A SnpRespPull to a snoop that offers no stash, and a
   stash answer with data, are unexpected.
3. A CompAck from T is expected only after CompData has been sent to T. Any
   other CompAck from T is unexpected.
4. StashOnceUnique invalidates every holder in P with acks to the home,
   whether T pulls or declines, and after a decline the line has no entry.
   The model sends StashOnce from I only, so a requester that holds the line
   itself is not checked.
5. StashOnceShared grants E only when no requester other than T has its bit
   set when CompData leaves. The home judges this from the presence bits, not
   from the copies. After a decline only T's bit is cleared, and the entry is
   removed if no bit is left.
6. The home never offers a stash to a target that holds the line or has an
   unanswered eviction buffer, because a StashOnce with T present is dropped
   and a write invalidates T first. The home needs no state of T for this.
7. The Comp of a StashOnce leaves at its decision even when T's entry waits
   for a recall, and the StashOnce's tracker then lives on until T has
   answered, T's entry is written and the read data is in.
8. While a stash is live, the line's next request, a recall of the line and
   T's own requests wait behind it. So no snoop of the line reaches T between
   its pull and its CompAck.
9. A write that names its own requester as target is served exactly as a
   WriteUnique without a stash.

Faults caught
~~~~~~~~~~~~~

No run of the model with the flows above, complete or stopped, found an error
in the protocol, so the counterexamples below come from faulty copies. ``model/stash_faults.py`` puts
each fault into a copy of the model, and ``make model-faults-stash`` requires
rumur to fail every copy with the message given here (``make model-faults`` runs
these and the atomics faults). It caught all six in 8 min 8 s (471 s of CPU
time, compiles included) at a load average of about 22. The traces are
shortened to the steps that matter, and each names the directed test that the
RTL phase must write for it.
C0, C1 and C2 are caches, and L is line 0.

**Final op before the write's B (review finding 20).** The final op issues on
T's CompAck with the write's B still to come.

1. C2 sends WriteUniqueFull to L, which no cache holds, with C1 as target.
   SnpStashUnique goes to C1 in the write's own job, and the memory write
   starts.
2. C1 pulls, gets CompData (E) and sends CompAck.
3. The tracker ends on the CompAck, and the B then arrives for a line with no
   transaction ("B for an idle line"). In the RTL the handoff would have
   started the next request's memory work beside the write.

Directed test: ``stash_compack_before_b``, with the B held back, AXI reordering
across IDs, and an atomic and a WriteUniqueFull of the line behind the stash.

**Declined stash ending before its entry write (review finding 22).** A declined
stash ends without waiting for the recall that writes T's entry.

1. C1 reads line 1, which takes the only way, and its CompAck is still to
   come.
2. C0 sends WriteUniqueFull to L with C2 as target. L has no entry, so the
   stash reserves the way and links the recall of line 1 behind C1's read,
   and SnpStashUnique goes to C2.
3. C2 declines, and the B of the write arrives. The tracker ends while the
   recall still waits behind C1's read.
4. C0's ReadShared of L finds the way reserved and no victim left ("miss finds
   no victim way"). With more ways it would take another way, and the recall
   would then write L into the reserved one, so the set would hold L twice.

Directed test: ``stash_decline_full_set`` (small build, every way of the set
busy, T declining, a read of the line right behind).

**Pull beside the target's own request (review finding 23).** The target pulls
while it has a request of its own for the line outstanding.

1. C1 sends WriteUniqueFull to L without a stash. C2 sends WriteUniqueFull to L
   with C1 as target, and it reaches the home first.
2. C1 pulls and gets CompData (E) with C2's value while its own write is
   still outstanding ("no copy beside the cache's own write"). Its core would read
   C2's value after its own later store.

Directed test: ``stash_target_own_request``, in which the cache model must
decline with every opcode outstanding, a WriteUnique and an atomic among them.

**Two snoops to T in one job (review finding 26).** The stash snoop goes in the
write's own job even when that job snoops T.

1. C1 reads L and holds it in E.
2. C2 sends WriteUniqueFull to L with C1 as target. The write's row sends
   SnpInv to C1, and the stash snoop to C1 would follow in the same job ("stash
   snoop to a target that still owes an answer"). The home could not tell the
   two answers apart, and in the RTL one of them would be lost.

Directed tests: ``stash_target_present``, and ``stash_broadcast`` with forced
broadcast on and T not present.

**CompData before T's entry.** CompData to T leaves before the recall has
written T's entry.

1. C1 reads line 1, which takes the only way, and its CompAck is still to
   come.
2. C0 sends WriteUniqueFull to L with C2 as target, and the recall of line 1
   is linked behind C1's read.
3. C2 pulls and receives CompData while the recall still waits, so C2 holds L
   with no presence bit ("inclusion").

Directed test: ``stash_pull_full_set``, which also measures the CompData
latency with and without a recall.

**StashOnceShared granting E beside sharers.** StashOnceShared grants E
whatever the presence vector holds.

1. C1 reads L (E) and evicts it, and C2's ReadShared is answered from C1's
   Evict buffer, so C2 holds L in S as the only sharer.
2. C0 sends StashOnceShared with C1 as target. C1 pulls and gets E while C2
   still holds S ("single writer").

Directed test: ``stash_once_shared_sharers``.

Galago-HA microarchitecture
===========================

Galago-HA is built around one in-order pipeline that owns the snoop filter and a tracker that holds every transaction in flight. Each access to the snoop filter is an op that goes through the pipeline exactly once and never stalls after issue. An op that cannot finish its work writes what it still waits for into its tracker entry and leaves, and a later op picks the work up. The tracker is the hub of the block. Every other unit names its work by tracker index, so the queues between units hold indices, are sized to N_TRK and cannot overflow.

The ports, messages and registers are specified in the interface specification. This note explains how we build them.

Pipeline
--------

=====  ==========================================================================================================
Stage  Work
=====  ==========================================================================================================
P0     request registered, compared with every buffered request for the same line and written to its requester's ingress buffer
S1     issue pick among the op sources that pass their bank slot and set interlock
S2     tracker allocated for a new request, snoop filter set read, line address compared with every tracker
S3     RAM data registered, SECDED syndromes and correction, address match reduced, chain append
S4     tag match, victim choice
S5     coherence decision, tracker update, snoop, memory and egress jobs queued, row write command
S6     row written back, snoop or AR flit on the port
=====  ==========================================================================================================

A request accepted in cycle t reaches ``m_snp`` or AR in cycle t + 6 when nothing else is queued, because the snoop and AR output registers are loaded straight from S5 when their queues are empty. The port itself only settles the credit and the error log. In cycle t + 1 the request sits in the P0 register, and if every buffer is empty then it cannot be behind a request of its line, so it is offered straight from P0. Otherwise it is compared with the buffered requests, written to its buffer and offered at t + 2 at the earliest. The RAM read, the ECC check and the decision each have their own stage so that none of them has to share a cycle.

The op sources, highest priority first, are handoff and finalize ops from the tracker, wake ops from the tracker, recall, fill and retry ops from the back-invalidation engine, new requests from ingress, and walk ops for the domain exit. A walk op that has waited three cycles takes the next slot that its bank and set allow, ahead of every other source, so a busy pipeline cannot starve an exit. The wait counts every cycle in which the walk op was offered and not granted, whether another source took the slot or another op held its bank slot or set. The count restarts only when the walk op is granted or none is offered. The pick masks every candidate that fails its bank slot or set interlock before it chooses, so a blocked source never holds up the others.

=======  =============================================================================================================
Op       What it does
=======  =============================================================================================================
NEW      a request from ingress, gets its tracker at S2, becomes a chain head or is appended to its line's chain at S3
WAKE     a chain successor that became head decides afresh on the current entry
HANDOFF  writes the finished head's final entry and decides for its successor in the same pass
FINAL    writes a finished head's final entry when it has no successor
RECALL   a recall of a busy victim line, ordered directly behind that line's current head
FILL     writes a waiting miss's entry into its reserved way once the recall is done
RETRY    a miss that waited for a recall tracker, or whose wildcard broadcast is done
WALK     reads one set for the exit walk and starts a recall for the first line, from a given way on, that shows the exiting requester
=======  =============================================================================================================

The snoop filter RAMs are single-port and have no write mask, so every op reads its whole set at S2 and writes the whole row back at S6. Two rules keep that safe without any forwarding path.

1. Bank slots. Each bank keeps a short reservation shift register, and an op issues only when its bank is free for the read at S2 and for the write at S6. Each op uses its bank port twice, so a bank carries at most one op every two cycles on average (two ops may issue in consecutive cycles when their reads and writes interleave), and the four banks two ops a cycle.
2. Set interlock. No op issues while an older op of the same set sits between S2 and S5. A line maps to one set, so no two ops of one line are ever in the pipeline together, and the address match is exact even though it spans S2 and S3.

A new request always reads its set. If its address matches a live tracker at S3, it is appended to that line's chain, gives up its interlock and its write slot, and rides on as a bubble.

Tracker and chains
------------------

A tracker entry holds one transaction: its line, set and way, opcode, requester, transaction id and QoS, whether it is a request or a recall, its chain link, and the flags of what it still waits for (snoop answers, CompAck, WrData, snoop data, memory read, memory write and its B, final write, fill, retry). It also keeps the gathered snoop results and the fields of any message it has yet to send.

Entries 0 to N_REQ - 1 are the requesters' reserved entries, the next four belong to recalls, and the rest are shared. A request takes a shared entry when one is free and its requester's own entry otherwise, and ingress only offers a request when one of the two is free. A recall takes one of its four or a shared one. Both picks for the next cycle are made a cycle ahead and registered. The recall's shared pick is the highest free shared entry, and the request's is the lowest, so the two differ exactly when two or more shared entries are free. We read that from the count of free shared entries, less a shared recall pick, rather than by comparing the two 128-bit picks.

Requests for one line form a chain through the tracker, in arrival order, and only the head works on the line. A tracker ends when every home-directed snoop answer, the CompAck where one is due, its data, its memory read or its memory write with B, and its final snoop filter write are in, and every message it owes has left on the port. Waiting for B keeps same-line memory accesses ordered at AXI, and waiting for the last message keeps an HTID from being reused while a message naming it is still queued.

Ending takes two steps. The entry first closes, which takes it out of the address match, and it is freed in the next cycle, when it wakes any successor appended up to and including the closing cycle. A new request that arrives as the head closes is therefore either woken as a successor or misses the match and starts as head with a fresh read of its set. A head that hands off leaves the address match in the handoff cycle, because from then on its successor serves the line and may close first. Were the handed-off entry still matched, a request arriving after its successor closed would find a chain with no tail.

The close pick takes the lowest ready entry above the one closed last and sets only that entry's closing flag. It runs in the cycle in which the entry becomes ready, behind each entry's ready term, so we keep it to one prefix OR. Its input is the ready vector twice, first masked to the entries above the last pick and then whole, so the lowest set bit of these 2 x N_TRK bits is the round-robin pick, and the two halves of its one-hot are ORed with no select behind them. For example, with 8 entries, entry 5 closed last and entries 2 and 6 ready, the masked half holds only entry 6, which is picked. With entry 2 alone ready the masked half is empty, and the lowest set bit is entry 2 of the whole half. The mask for the next pick comes from the same prefix. Every level of the prefix is marked ``keep``, because synthesis otherwise folds it into a chain of single bits whenever its own estimate has time for that, and the ideal-clock figure then failed on it (see Budgets). The pick is registered one-hot, and the closing flags are that register and its copy a cycle later, for the free. The index of the closing entry is encoded from the register in the close cycle, where the free's registers and the predecessor compares have the time for it. Its successor drops the link to it one cycle later, from the registered close, which is still a cycle before the free, so the index cannot have been reused. In that cycle the successor already counts as first live through the same compare. Everything the free will do is worked out in the close cycle from registers: whether it wakes a successor, which one, and the line and set of the wake. The only late change there is an S3 append to the closing tail in that cycle, which is taken in, and a closing entry never hands off, which the bound checker asserts.

Each entry keeps the way it holds under the busy-way rule of the interface specification (section Victim recall). The decision at S5 writes the way, a recall gets its victim's way when it is allocated, and a successor woken by a free takes over its predecessor's way when it has none. At S3 the tracker ORs the ways of every busy entry of the op's set into a busy mask, except those of misses waiting for a fill, which go into the reserved mask, and S4 picks the victim from both. Between the masks and the decision a way can stop being busy but never become busy, because a new holder appears only at an S5 decision in the same set, which the set interlock keeps out, or takes over a way that was already held. A miss whose victim way is busy links its recall at S5 behind the first live member of the victim's chain. When the way is busy only because of an entry that has handed off, closed or written another line, the compare finds no live member and the recall is queued as a wake op at once. A run of atomics that is under way is the exception (section Passing the line).

The wake queue takes one push a cycle. A free's wake goes first. A recall wake that meets one is held as a bit of its tracker and pushed, lowest tracker first, in a later cycle with no free wake. While a recall wake is held no entry closes, so the frees already on their way leave the push port to it within two cycles. The pick of the cycle before the stop and the one before that can still free an entry with a successor in the first two cycles of the stop, and from the third cycle on a held wake is pushed in every cycle. A stop therefore lasts at most two cycles more than the number of wakes it holds. The close bound of the interface specification (section Latency) counts the stopped cycles out, and the bound checker asserts both the counted bound (``a_close_bound_run``) and the push from the third cycle (``a_hold_push``). The unit test counts the recall wakes held this way, one in its small-build run.

The decision at S5 writes the final entry whenever the flow sends no snoop. Otherwise it only adds the requester's presence bit, and one later op writes the rest. When a head with a successor gets the last answer it waits for, the tracker raises a HANDOFF request in the same cycle, and the op can issue in that cycle. For a forwarded read that is the later of the CompAck and the owner's SnpResp, which can come in either order, and the protocol model showed that a handoff on CompAck alone loses the owner's answer. The op writes the head's final entry and decides for the successor, so the successor's snoop leaves at most 5 cycles after that answer was on the port. A hot line therefore costs one op a handoff. A head whose last answer finds no successor raises a FINAL op in the same way.

The response port arrives late in the cycle, so we do not let it reach the issue pick through the tracker fields. Every cycle the tracker works out from its registers which entries an answer would start, and whether each one's set is clear of S2 to S5 and its bank is free. An entry is armed for CompAck when it waits for nothing else but its CompAck (or its CompAck and a snoop round that ends in this cycle) and has a successor or a final write to make. It is armed for SnpResp when it waits for its final write and no CompAck, and the snoop gather flags that its next SnpResp is its last one. The HTID of the answer then selects one precomputed bit, which is the only part of the port that reaches the pick. The set match is made once against the op at S2 and shifted along with it, which is exact because an armed entry has held its set since long before its decision. An answer whose op cannot issue at once goes into the handoff queue. The oldest queued op waits in a head register with its set, and the issue stage checks it like any other source, so no queue pointer reaches the issue pick. Both queues write their tail slot whenever they may push, and the grant only enables the pointer flops. The fill level is the difference of the pointers, which carry one bit more than the index to tell a full queue from an empty one. The snoop gather registers the SnpResp's results one cycle after the port, which is still two cycles before the op reads them at S5.

A successor never starts while its head still waits for data or for memory. Only a read expects a CompAck, so only a read hands off. A read that wrote memory (dirty data from a wildcard broadcast) gets its retry, and with it its CompData and CompAck, only after the B of that write. Every other head ends with a FINAL op, and its successor is woken when the head is freed, which needs the B. The bound checker asserts this for every handoff.

A request whose line misses every good way of a set with a wildcard is decided twice. The first decision sends the broadcast, and the tracker writes any dirty data that it brings to memory. Once every answer, that data and its B are in, the tracker asks for a RETRY, and the retry's decision serves the request as a miss. The second decision must start from nothing, so the end of the broadcast clears the entry's snoop data flags, its memory write flag, the gathered from-buffer and pass-dirty results and its ``err``. A failed B of the broadcast's write is therefore only logged (AXI_WRITE), and the request's ``err`` comes from its own read or write after the retry. Two cycles after the retry pick, the tracker also empties the entry's data buffer slot on a second clear port. The retry's own decision can only ask for WrData or a read several cycles later, at S5. For example, a WriteUniquePtl of a line behind a wildcard way first writes the owner's dirty line with every strobe. It then gets its DBIDResp from the retry, writes its own bytes with its own strobes, and sends its Comp after that second B. A miss that waits for a way is retried without a broadcast and keeps its slot, because its read has already left.

=========================================  ===  ===================================================
Signal                                     Dir  Meaning
=========================================  ===  ===================================================
``slot_clear_valid``, ``slot_clear_trk``   out  the entry is freed, and its slot is emptied
``slot_reset_valid``, ``slot_reset_trk``   out  the entry's broadcast is done, and its slot is emptied for the retry
=========================================  ===  ===================================================

A miss that finds every candidate way of its set reserved, or no recall tracker free, waits for a retry. Its memory read has already left. The back-invalidation engine keeps the waiting misses in one queue in age order and sends only the oldest into the pipeline, as a RETRY op. If that retry fails again, the engine learns it six cycles after the grant and keeps the miss at the head, so the head is tried at most once every eight cycles. While any miss of a set waits, every other miss of that set (a new request, a woken successor or a handoff successor) leaves the ways alone and joins the queue behind it. The exception is a miss whose line already sits in an empty way of its own. Without that rule a stream of new misses could take each way as soon as its fill freed it, and the head could wait without bound.

Within its set the head therefore only gains ways while it waits, and it takes the first way whose reservation ends. A reservation ends with its fill, one recall after the miss that made it, so the head waits at most the longest recall in progress in its set (the snoop round trip, the memory write and its B when the victim was dirty, and the fill op) plus eight cycles and any wait for a free recall tracker. A miss k places back in the queue waits at most k + 1 such times. We measured the wait from a miss's first failed decision to the decision that gave it a way in random_recall, seeds 37, 1, 2 and 3 of the small build. The longest was 38 cycles (48 before misses yielded to waiting ones), and no miss failed more than once. A variant of that run with a single set and snoop answers delayed by 20 to 80 cycles made no miss wait at all, so the bound has not been reached in simulation.

A set whose every way is a wildcard has no way to wait for, because a wildcard is never a victim. The S5 record flags such a set (``s5_no_good_way``), and the decision then serves a miss there without an entry. After its broadcast the request reads memory and gets its CompData in E, but it takes no way, writes no entry and never retries. The wildcards already count as holding every bit of the set, so the line stays covered. A stash that the request carries is dropped, and a live stash whose set lost its last good way while it waited skips T's entry the same way. For example, when SF_INJECT has turned all 16 ways of set 5 into wildcards, a ReadShared of a line of set 5 sends SnpCleanInv to every online requester and then its AR, and its CompData follows the R beats with no entry written. The disable mask plays no part here, because it is ignored in a set that has no enabled good way.

Domain exit
-----------

An exit is run by ``gha_bie_walk`` beside the pipeline. Ingress takes DomainExit into the requester's buffer like any request, stops its credit returns and refuses anything it sends later. The DomainExit issues as a NEW op and gets a tracker, but it names no line, so it joins no chain and matches nothing. Its decision only marks a deferred Comp, which the tracker holds back until the walk releases it.

Exits queue in a small FIFO of requester ids and are walked one at a time. Once the requester's earlier requests have left its buffer, the walk issues one WALK op a set, from set 0 up, and it carries the requester in the op's tracker field and a starting way in the second one. At S4, ``gha_sf_walk`` picks the first way from the starting way on that shows the requester's bit or is a wildcard, and rebuilds its line from the stored tag. The decision at S5 allocates a recall tracker for it from the recall pool or the shared pool, with the DomainExit opcode and the exiting requester as its source. A set that has a second such way, or whose recall found no free tracker, goes into a redo queue of eight entries with the way to restart from, and redo reads go ahead of new sets. The queue cannot fill because it only grows when a read leaves S5, and at most four walk reads are in the pipeline.

Every walk recall is linked through the chain logic of a busy victim's recall, even when its line is idle. The link step then finds no live member and wakes the recall at once, so the recall decides in its own WAKE op on a fresh read of the set. That keeps a single path for the case where the line has a transaction in progress, and the recall then waits behind it. The decision sends SnpCleanInv to the exiting requester when the entry still shows it, and the FINAL op after the answer removes the bit as for an Evict. A line that misses every good way of a set with a wildcard (the case of a recall for a wildcard way) goes through the usual wildcard broadcast and retry instead.

A pass ends when every set has been read, the redo queue is empty and no walk op is left in the pipeline. We run another pass when this one started a recall for a good line, or when any S5 row write left the requester's bit set. After a clean pass we wait until no tracker other than the DomainExit names the requester, and a write of its bit in that time sends us back to a new pass. Then the requester is taken out of the online mask that the decision sees, so no later decision snoops it, and we wait until every tracker that was live at that point has been freed. The snapshot is taken one cycle after the mask changes, because a recall allocated by the last decision that saw the requester online becomes busy only then. Finally ``dom_ack`` falls, DOM_EXIT clears and the DomainExit tracker sends its Comp.

The tracker reports the requesters that live transactions name as a registered vector of N_REQ bits, reduced from every entry. It is one cycle late, and that is covered by the four cycles for which the requester must stay idle before we leave it out of the decisions.

Far atomics
-----------

An atomic (AtomicStore, AtomicLoad, AtomicSwap or AtomicCompare) is executed at the home. We get the line, take it away from every cache, run the operation once in the data buffer's ALU and return the old value. The atomic travels through the pipeline and the tracker like any other request, and only a few units know about it.

Request fields
~~~~~~~~~~~~~~

Ingress keeps the atomic operation, the size and the byte offset (``s_req_addr[5:0]``) with the buffered request, and the snoop filter carries them from S1 to S2 beside the opcode, where the tracker stores them with its entry. For any other opcode the three fields are stored as zero.

Ingress also checks the fields on the port and marks a malformed atomic. It is malformed when its size is out of range for its opcode (above 8 bytes, or above 16 for AtomicCompare), when the offset is not aligned to the size, or when AtomicSwap or AtomicCompare carries a nonzero operation. The tracker keeps such a request out of the address match, the way it already keeps out a DomainExit, so it is never appended to a chain and always reaches S5 as a NEW op. The decision answers it there with Comp (I, err PROTOCOL) and logs it under ATOMIC_MALFORMED, and the tracker ends with that Comp. It gets no DBIDResp, so the requester sends no WrData for it.

Decision rows
~~~~~~~~~~~~~

Every row reads memory, and none writes the entry at S5 or allocates a way, so an atomic never starts a victim recall. An atomic from the recorded owner is served by the owner row like any other, because its own earlier ReadShared or Upgrade may have made it the owner.

===================  =============================================================================  ========================
Entry                Snoops, answers to home                                                        Entry written later
===================  =============================================================================  ========================
none                 none                                                                           none
sharers only         SnpInv to every sharer, the requester included                                 freed by the FINAL op
owner X              SnpCleanInv to X (the requester may be X), SnpInv to the other sharers         freed by the FINAL op
wildcard             SnpCleanInv to every online requester, with no retry afterwards                none
===================  =============================================================================  ========================

The home cannot tell E from M, so it reads memory in the owner row as well, and the owner's dirty data replaces the memory beat it overlaps in either arrival order. A row with snoops waits for its FINAL op, which the last SnpResp raises as for a CleanInvalid, and that op writes an empty entry.

DBIDResp leaves at the S5 of the atomic's first pass, so operands of atomics that wait in a chain are at home before their turn. A head gets it from the decision. An atomic appended at S3 never reaches S5, so the tracker marks it as waiting for WrData and sends the DBIDResp through its deferred message pick, two cycles later, which is the cycle its S5 would have been. Its later WAKE or HANDOFF decision therefore sends none. An atomic that was sent DBIDResp waits for its WrData before it can end, so a late operand never lands in a reused tracker.

The completion waits for the result. AtomicStore gets a dataless Comp and the other three get a CompData of one beat (the beat of ``offset[5]``), both with state I and AckCnt 0, and no CompAck is expected. Egress reads only that beat for such a job, and the data buffer answers the read with the old value in the field's lanes and zero elsewhere.

Execution
~~~~~~~~~

The fields of the atomic stay with its tracker entry. ``gha_trk_atomic`` sends the atomic to the data buffer's ALU once the tracker has its operand, both beats of its memory read, every home-directed snoop answer with any snoop data merged into the slot, and its final entry write. Until then a sharer may still hold the line, or an E owner may still turn it into M and send dirty data, so an earlier result could be stale or be overwritten. The pick takes the lowest ready tracker, a second stage looks up its chain successor, and the command register holds until the data buffer takes it. A started flag keeps the tracker from being sent twice, and the data buffer reports the result by tracker index.

=======================  =====  ===================================================================
Signal                   Dir    Meaning
=======================  =====  ===================================================================
``exec_valid``           out    command held until ``exec_ready``
``exec_trk``             out    tracker, which names the slot and the operand entry
``exec_opcode``          out    AtomicStore, AtomicLoad, AtomicSwap or AtomicCompare
``exec_atomic_op``       out    operation of AtomicStore and AtomicLoad
``exec_size``            out    log2 of the field size in bytes
``exec_offset``          out    byte offset of the field in the line, bit 5 is the beat
``exec_pass``            out    the new line goes to the successor's slot
``exec_pass_trk``        out    the successor that takes it
``exec_done_valid``      in     result written, old value ready for CompData
``exec_done_trk``        in     tracker of the result
``exec_done_err``        in     the value was left unchanged, err DATA
``exec_done_dirty``      in     the line came from an owner's SnpRespData
``exec_done_failed``     in     the line came from a failed memory read
=======================  =====  ===================================================================

As soon as the result is in, the completion is picked (AtomicStore Comp, or the single-beat CompData with the old value). It does not wait for memory, because every snoop answer is in and every later access to the line waits behind the atomic in its chain. An error in the B of the line write is therefore only logged (AXI_WRITE). A poisoned operand gives err DATA to its own atomic, and a poisoned line or a failed read gives err DATA to every atomic that works on the line. An appended atomic can see its poisoned operand before it is decided, so that error is kept. The tracker takes an atomic's err from ``exec_done_err`` alone and never from its R beats, because owner data that makes the whole line leaves a failed read with nothing to spoil. For example, an AtomicLoad of a line that its owner holds in M executes on the owner's dirty beats even when both R beats come back with SLVERR. Its CompData carries the old value with err OK, the new line is written to memory, and the failed read is only logged (AXI_READ).

Passing the line
~~~~~~~~~~~~~~~~

When the successor of the executing atomic is a well-formed atomic, the command asks the data buffer to put the new line into the successor's slot, and the head writes no memory. In the cycle the data buffer takes the command, the successor is started and decided in the tracker without a pipeline op, because it needs no snoop filter work, no read and no snoop. Its own execute follows as soon as its operand is in, and when the two executes are three cycles apart the data buffer forwards the new beat from its insert register. In every other case (a non-atomic successor, a recall, or no successor at all) the head writes the whole line with every strobe set and ends after B, and its free wakes the successor, which reads memory again. A line from a failed read that no owner data replaced is not written at all. The member that ends a run writes the line once, so a run of k atomics makes one memory read and one memory write. For example, three AtomicLoad ADD from requesters 0, 1 and 2 in a chain execute as 0, 1, 2, the first reads memory, and only the third writes.

Three rules keep the run in order.

1. A head is picked for execution only after its final entry write. From then on it is no first live member of its chain, and its line has no entry that a miss could take as a victim. A recall linked earlier becomes its successor, and the head writes memory instead. A recall that comes later (a walk recall of a wildcard way, for example) finds no first live member while the run waits, so it is linked behind the chain's tail. A place nearer the head could fall between two members that pass the line, because the head's successor lookup may already be under way. The last member then sees the recall as its successor and writes memory.
2. The head that passed its line counts as handed off, so its free wakes nobody, and the successor is never started twice.
3. The successor keeps its link to the head and does not close until the head has closed, so the members of a run close in chain order. An appended atomic that arrives after the head has chosen to write memory waits for B and reads memory, which is slower but correct.

A head that passes its line still ends only when its completion has left. The chain checker counts the pass as a start and checks its order, and it asserts that the member that takes a line closes after the one that passed it. The chain proofs drive the pass under the rules of ``gha_trk_atomic`` and prove its order, its exactly-once start and the close order of a run (see the formal page). They assume that no recall of a line is made while a run of that line executes, so the recall that is linked behind the tail of a running run (an exit-walk recall of a wildcard line, see below) is checked in simulation only, by ``atomic_walk_wildcard_run``.

Timing
~~~~~~

No atomic term reaches the address match, and the decision rows are flat AND terms beside the existing ones. The execute pick and the successor lookup each take their own cycle, so the only new multiplexers (the successor index and its atomic flag) sit between two registers.

=========================  =========================  =====================  ===================================
Unit run                   Estimate with wires        Ideal clock            Worst path by the estimate
=========================  =========================  =====================  ===================================
``gha_dec``, release 1.0   met, 11 ps to spare        met, 8 ps to spare     ``s5_hit`` to ``upd_done_now``
``gha_dec``, atomics       met, 7 ps to spare         met, 32 ps to spare    ``s5_hit`` to ``upd_ack_cnt``
``gha_trk``, release 1.0   met, 17 ps to spare        -52 ps, 13 failing     ``ack_trk`` to ``hf_line``
``gha_trk``, atomics       met, 16 ps to spare        -126 ps, 104 failing   ``s2_set`` to ``hf_now``
=========================  =========================  =====================  ===================================

All four rows come from ``make synth-unit`` (``UNIT=gha_dec`` and ``UNIT=gha_trk``), the release rows on the commit before the atomics. Of the 104 ideal-clock failures of ``gha_trk`` with atomics, 101 end in the predecessor flags of the chain entries and start at ``ack_trk``, through the handoff select and its unbuffered fan-out to every entry, two end in ``hf_set`` and one in ``hf_now``. That path carries no atomic logic, but it got longer in this run, and it has to be looked at before the layout.

Events and debug
~~~~~~~~~~~~~~~~

The event list gains two numbers, so it holds 26 events.

======  ===========  ==========================================================================
Event   Name         Counted
======  ===========  ==========================================================================
24      ATOMIC_EXEC  once for each execute command the data buffer takes, in the following cycle
25      LINE_PASS    once for each line passed to an atomic successor, in the following cycle
======  ===========  ==========================================================================

Both come from flops in ``gha_trk_atomic``, so the debug probe lines them up with the events that are seen one cycle late. The probe groups and comparators carry the full request opcode, so atomics show in them without any change, and the malformed class is one of the protocol errors that raise PROTOCOL_ERROR.

Cache stashing
--------------

The RTL serves cache stashing as the interface specification describes it. The decision offers a stash to its target T whenever none of the drop reasons holds, and drops it otherwise, in which case the request is served as if it carried no stash. A served stash sets T's bit or makes a new entry for T, sends T a stash snoop through the snoop unit, and for a StashOnce or a partial write reads memory. The tracker sends T its CompData after a pull, takes T's CompAck, and raises the stash's FINAL itself once T and memory are done. The data buffer merges the memory read of a partial write under the requester's and the owner's bytes.

Request fields
~~~~~~~~~~~~~~

Ingress decides on arrival whether a request carries a stash. A StashOnce always does, a WriteUniqueFull or WriteUniquePtl does when ``s_req_stash_valid`` is set, and every other request drops both fields. It keeps a stash flag and the 4-bit target with the buffered request, and a request without a stash keeps target 0. The target is not checked here, because the specification finds a bad target at the decision. The snoop filter carries the two fields from S1 to S2 beside the atomic fields, and the tracker stores them with its entry and reads them out at S5 for both trackers of the op, so a stash that waits in a chain is decided by its WAKE or HANDOFF op like any request. A recall clears them when it takes an entry. STASH_CTRL.EN is taken at issue and carried to S5 with the what-if overrides, so a write of the register applies to the ops that issue after it.

The opcode is 5 bits wide all the way from the port to the tracker, and 0x10 to 0x1F reach the decision as illegal opcodes. The probe lanes and comparators of the debug unit keep their 4-bit opcode field.

Decision
~~~~~~~~

A stash is decided in the op that serves its request's own row: the NEW or WAKE op, the HANDOFF op that starts it as a successor, or for a write that met a wildcard the RETRY after its broadcast. When none of the drop reasons holds, the stash is served. Otherwise it is dropped and counted in STASH_DROP as before. A served stash is not counted there, and a dropped one is counted once. The drop reasons are those of the specification: a target that is the requester, offline or exiting, at or above N_REQ, STASH_CTRL.EN low, a StashOnce that finds an owner, T's bit or a wildcard set, and any stash in a set with no good way. A target at or above N_REQ is also logged as STASH_TARGET with the requester and the line, on the decision's error record and one cycle after S5. A request that carries a stash never has a protocol error of its own, so the two never meet in one decision.

A served stash writes T into the line's entry in the S5 row write. When the line has an entry, T's bit is added to it. When it has none, the row makes a new entry with P = {T} and owner T and takes a way as for a read miss from T, through the same way-choice terms: a free way or the line's own way, otherwise a victim recall with the stash's tracker as the miss, otherwise a retry. The FILL op of a live stash writes {T} and owner T, and a RETRY of a live stash only takes T's way. It sends no Comp, DBIDResp, stash snoop or AR again.

The stash snoop goes to the snoop unit on a port of its own (``ss_valid``, ``ss_trk``, ``ss_line``, ``ss_tgt``, ``ss_opcode`` and ``ss_after_job``). It is SnpStashShared for a StashOnceShared and SnpStashUnique for the rest. ``ss_after_job`` is set when the write's own snoop job (or the SnpInv job of a StashOnceUnique) reaches T, that is when the line has an entry and either T's bit is set or FORCE_BCAST is on. The stash snoop then leaves after T has answered that job. A write that met a wildcard is decided by its RETRY after the broadcast, and its stash snoop leaves then with ``ss_after_job`` clear.

A StashOnceUnique on a line with an entry sends a SnpInv job to every requester in P, R included, with the acks to the home. Under FORCE_BCAST the job goes to every online requester, like every SnpInv row, so it reaches T and the stash snoop waits for it. A StashOnce and a WriteUniquePtl with a stash send their AR in the decision. Every served stash sets the tracker's final-write wait, because the final entry depends on T's answer.

The grant is E, except for a StashOnceShared on a line that has an entry, which grants S. The FINAL of a live stash writes P = {T} and owner T after a pull with E, and the entry as read after a pull with S. After a decline it writes the head's own final entry without T's bit, which for a StashOnceUnique is no entry.

For example, requester 1 sends a WriteUniqueFull of line L with a stash to requester 5, and L has no entry but its set has a free way. The NEW op sends DBIDResp to 1 and SnpStashUnique to 5 with ``ss_after_job`` clear, writes P = {5} and owner 5 into the free way, and sets the final-write wait. Had L held an entry with 5's bit set, the write's own SnpInv would reach 5, so the row would set ``ss_after_job`` and the stash snoop would leave only after 5 had answered that SnpInv.

Tracker
~~~~~~~

Each tracker entry keeps five stash fields: the stash is live (from the decision that accepts it until the free), the grant, T has answered, T has pulled, and T's ``txn_id`` (taken from the pull). The snoop unit reports T's answer one cycle after the response port on ``stash_rsp_valid``, ``stash_rsp_trk``, ``stash_rsp_pull`` and ``stash_rsp_txn``.

T's CompData is a second request of the entry at the deferred message pick (``egr2``), and the entry offers its own Comp first. It fires once T has pulled, every answer to the entry's own snoops and their data are in, the WrData is in, the last R beat is in, and T's entry has been written (no FILL, RETRY or wildcard broadcast pending). It does not wait for the B. After a failed read of a StashOnce it carries ``err`` DATA. A failed stash read leaves the writer's own ``err`` alone, because the writer's bytes still reach memory. The memory write of a WriteUniquePtl with a stash waits for its last R beat, which tells whether the line is whole.

T's CompAck is taken when the entry waits for it, that is after its CompData has left, and ``ack_src`` is T. Any other CompAck is checked as before and logged as UNEXPECTED_RSP.

The snoop unit drops a SnpResp with data from T to a stash snoop, and the tracker makes sure that its data beats are dropped as well. Up to the stash snoop, T can only be sending data for the write's own snoop. After it, a beat from T is taken only when T answered the write's own snoop with data, because the dirty beats of that answer can still follow the stash snoop. Every other beat from T answers the stash snoop and is refused. Each entry keeps two flags for this, set when its stash snoop leaves and when T's SnpResp to the entry's own snoop carries data. The second flag is set from a register a cycle after the response port, which keeps the late port off the entries. That is early enough, because the stash snoop that T's answer releases leaves at least two cycles after the answer. The refusal is registered from the data port's valid and source, and it masks the entry's ``expect_snpdata`` bit in the cycle in which the data buffer decodes the beat. The data buffer then drops the beat and logs UNEXPECTED_DAT with T as the source. Note that the rule relies on T sending the beats of its answers in order. A second copy of a beat that was already taken is dropped as before.

For example, X holds L in M and W writes part of L with a stash to T, which holds nothing. T answers the stash snoop with a SnpResp with data and two SnpRespData beats before X has answered its SnpCleanInv. Both beats are dropped and logged with T as the source, and memory and T's CompData get W's bytes over X's line. Had T been the owner, its dirty beats for the SnpCleanInv would still be taken after the stash snoop had left.

=============================================  ===  =================================================
Signal                                         Dir  Meaning
=============================================  ===  =================================================
``stash_snp_valid``, ``stash_snp_trk``         in   a stash snoop leaves on the snoop port, and its HTID
``resp_with_data``                             in   the SnpResp on the response port carries data
``dat_valid``, ``dat_src``                     in   a beat on the data port, and its source
=============================================  ===  =================================================

The FINAL of a live stash is raised by the tracker, not by an answer. It is due once T has answered (its CompAck after a pull, or its decline), every own snoop answer and its data, the WrData, the last R beat and the B of the memory write are in, and T's entry has been written. The due bits are registered and picked round robin. A picked FINAL enters the handoff and finalize op queue through its head register in its pick cycle when the response port carries no answer. Otherwise it waits one cycle in a hold register and goes in during the next cycle whatever the port carries then. If the port is busy again, the queue takes the held op as a lead push from the hold register into its tail slot, and the answer's op, if the answer raises one, goes into the slot behind it. An empty head takes the held op, and an answer's op that is not granted at once then queues behind it. The set of the picked FINAL comes from a decoded select and enters the head's set register last, so the answer-raised path keeps its timing. When the last R beat is the last thing a stash waits for, its FINAL falls due in that beat's own cycle. The raise on the last SnpResp is masked for a live stash. A stash tracker never expects a CompAck of its own, so it never hands off, and its successor is woken at its free.

Two shortcuts serve the CompData latency. T's CompData request takes the WrData report in its own cycle, and it skips the deferred message's select register when that stage is empty, going straight to the output register. Egress sends the first beat's read to the data buffer in the job's arrival cycle when its CompData queue is empty (section Egress). With them the first beat leaves 5 cycles after a pull that comes last: the snoop unit's answer register, the request register, the output register, the data buffer read and the beat register. A partial write whose last R beat comes last takes up to 5 cycles more, for the data buffer's merge and report of that beat. The target of 4 cycles is missed, and the verification page lists it as a known issue.

A picked FINAL is therefore in the op queue, or in its head, at most one cycle after its pick, however busy the response port is, and from there it waits for issue like any other op. Answers to other lines can no longer keep a stash's line closed. The bound checker asserts that the hold never lasts two cycles (``a_stash_hold_once``) and that the queue has room for both pushes (``a_stash_spill_room``), and the chain harness proves the first in its proof tasks (``a_stash_hold_bound``). The tracker unit testbench counts every cycle from due to queued and fails a FINAL that waits more than 16.

While a stash is live, ``req_live`` names T as well as the requester, so step 4 of T's domain exit waits for the stash to end.

Snoop unit
~~~~~~~~~~

A stash snoop from the decision goes out ahead of every job flit on a bypass of its own, and takes the shared snoop credits. A stash snoop that cannot leave at once (no credit) or that waits for its job (``ss_after_job`` set, sent after that job's last answer) is kept. T and the opcode are kept in flops, and the line in a store of its own indexed by tracker, so a recall's job from the same decision never overwrites it. Kept stash snoops are picked round robin in two levels, first a group of eight trackers and then the place in the group. They go ahead of job flits that are in progress or queued, but yield to a job that bypasses an idle engine, so a stash never delays the first snoop of a handed-off successor.

A stash snoop carries no ``fwd_id``, ``fwd_txn_id`` or ``ack_to_req``. The job's requester and ``txn_id`` are put into those fields only for SnpFwdShared, SnpFwdUnique and a SnpInv with ``ack_to_req``, so a SnpCleanInv, a SnpCleanShared, a SnpInv answered to the home and the snoops of a recall leave them at 0. The snoop checker asserts this for every flit.

T's answer is awaited from the cycle after the stash flit. A SnpResp without data or a SnpRespPull from T to that tracker is the stash answer. It is not counted against the tracker's job and does not take part in the handoff trigger. A SnpRespPull in any other case, or a SnpResp with data to a stash snoop, is logged as UNEXPECTED_RSP.

Note that a SnpResp with data from T is dropped without answering the stash, so the stash still waits for T's answer. A T that sends nothing more would hold the tracker until reset.

Data buffer
~~~~~~~~~~~

``alloc_stash`` marks a slot that serves a WriteUniquePtl with a stash. An R beat for such a slot is written whole when no mesh data has reached its beat yet. Otherwise it goes into a one-entry hold register and is merged ahead of the merge queue, filling only the bytes that neither the WrData (by its byte enables) nor the SnpRespData brought. Owner data that arrives after an R beat queues behind it. A stash R beat waits with ``RREADY`` low while another one is held, or while a mesh beat of the same slot and beat is in the decode stage. Neither read client reads a slot whose R beat is still held.

After a good read the slot is whole, with every strobe set. After a failed read the strobes cover the requester's bytes and the beats that the owner returned, and a beat is poisoned when it needed the failed read. ``rda_poison_any`` is the OR of the poison of both beats, and it is given with every read beat.

For example, R writes bytes 0 to 7 of beat 0, the owner answers without data, and both R beats arrive after the WrData. Each R beat is held and merged in turn, filling bytes 8 to 31 of beat 0 and the whole of beat 1. If the read fails, the memory write carries beat 0 with only bytes 0 to 7 strobed and beat 1 with no strobes, and both beats are poisoned for T's CompData.

Note that a held stash R beat holds the whole R channel, so beats for other slots wait as well, and no proof bounds how long a beat stays held.

Egress
~~~~~~

T's CompData is an ordinary deferred CompData job with the stash flag set. It carries T as target, the ``txn_id`` of T's SnpRespPull, the grant (E or S) in its state field and ``ack_cnt`` 0, and egress reads both beats of the tracker's slot as for any CompData. With every beat it reads, the data buffer also returns the OR of the poison of both beats of the slot (``rda_poison_any``). For a stash, egress sets ``err`` to DATA on both beats when that bit is set and to OK otherwise, and each beat keeps its own poison bit. The first beat can therefore already carry DATA when only the second beat is poisoned. A stash job that carries ``err`` DATA itself, which the tracker gives T's CompData after the failed read of a StashOnce, poisons both beats, as the error table of the specification asks. The CompData of a read is unchanged, and there ``err`` DATA still poisons both beats.

A CompData job that finds its queue empty does not wait for the queue: egress asks the data buffer for its first beat in the job's arrival cycle and pops nothing. This takes a cycle off every CompData, and the high-water mark of the egress queues (HWM_EGRQ) no longer counts a CompData job that never entered its queue.

One tracker can owe the writer's Comp and T's CompData at the same time. They go into the two deferred queues, which are separate, and the tracker offers the Comp first. Each deferred queue holds four jobs and pushes back through ``egr2_ready``, and the tracker holds a job on the port until it is taken, so a full Comp queue only delays the CompData behind it. The depth of four therefore sets how far the trackers can run ahead of the credits, never whether a job fits. The immediate queue keeps its depth of one message a tracker without back-pressure, because a stash adds no immediate message. The StashOnce's Comp and the writer's DBIDResp were sent by the decision before stashing too, and a RETRY of a live stash sends nothing.

The egress checker requires that every stash job is a two-beat CompData to a target below N_REQ with state E or S and ``ack_cnt`` 0, that a poisoned stash beat comes with ``rda_poison_any``, and that both beats of a stash CompData leave with the same ``err``, which is DATA exactly when a beat of the slot is poisoned or the job carries DATA, and that a job's DATA poisons the beat.

Events
~~~~~~

=====  =============  ===============================================================================================================
Event  Name           Source
=====  =============  ===============================================================================================================
26     STASH_SNP      the snoop flit register with a stash opcode, registered in the top for the counters like SNP_SENT
27     STASH_PULL     a SnpRespPull on the response port, registered in the snoop unit like SNP_RESP
28     STASH_DECLINE  a SnpResp from T that answers its stash snoop, registered in the snoop unit like SNP_RESP
29     STASH_DROP     the decision at S5, registered in the top for the counters like RECALL
=====  =============  ===============================================================================================================

Timing
~~~~~~

============  ============  =======================  ==========================
Unit run      Cells         Estimate with wires      Ideal clock
============  ============  =======================  ==========================
``gha_dec``   1,671         met, 0.2 ps to spare     -12.2 ps, 2 endpoints
``gha_trk``   208,478       met, 24.2 ps to spare    met, 17.1 ps to spare
``gha_snp``   16,858        met, 23.3 ps to spare    met, 40.4 ps to spare
``gha_dbuf``  81,380        met, 0.9 ps to spare     met, 102.5 ps to spare
``gha_egr``   16,037        met, 548.9 ps to spare   met, 521.8 ps to spare
============  ============  =======================  ==========================

Every row comes from the unit runs of ``make equiv-large`` on the final RTL (commit 6e949b9), which are ``make synth-unit`` runs with the stage record of the equivalence checker. In the release 1.1 runs the decision had 7.2 ps and 32.0 ps to spare, the tracker 17.1 ps and -49.2 ps with 80 failing endpoints, the snoop unit 207 ps and 175 ps, the data buffer 16.6 ps and 150.9 ps, and egress 584 ps and 651 ps. The decision lost its margin to the stash go and the snoop job's valid, which were reworked so that the whole build's worst paths no longer run from the decision into the snoop unit. Earlier runs on the unit branches gave the decision 4.8 ps and 3.7 ps to spare and the snoop unit 42.8 ps and 32.1 ps, before that rework. With the flag for a set with no good way, ``make synth-unit UNIT=gha_dec`` gives the decision 3.2 ps to spare by the estimate and -2.7 ps with 9 failing endpoints by the ideal clock, with 1,678 cells.

With the lead push of a held stash FINAL and the snoop unit's field gating, ``make synth-unit`` gave the tracker 208,365 cells, 19.5 ps to spare by the estimate and -70.2 ps with 13 failing endpoints by the ideal clock, and the snoop unit 16,866 cells, 24.5 ps and 87.8 ps. An earlier tracker run on nearly the same RTL (the queue's two writes in the other priority) gave 208,469 cells, 17.1 ps and -125.6 ps with 347 failing endpoints. A repeat of the run on the RTL before the change gave its figures again exactly, so the spread comes from synthesis restructuring nearly the same RTL, not from the run itself. In both runs most failing endpoints are the op source outputs fed from ``ack_trk`` and ``s2_set`` and the successor fields of the recall link, whose logic the change left alone, and a few are the head's set register behind the stash pick. The estimate's worst path is a port-to-port path in both runs. The ideal-clock failures of the tracker have to be looked at again in the next ``make synth-large``.

Units
-----

``gha_top`` instantiates the units and nothing else.

===============================  ============  =================================================================================================================  ======================================================================================================================================================
Unit                             Module        Takes                                                                                                              Gives
===============================  ============  =================================================================================================================  ======================================================================================================================================================
request ingress and QoS arbiter  gha_ingress   request flits, online mask, credit grants, throttle and age limit, bank and interlock state, tracker availability  new request candidates, request credits, offline and credit errors
snoop filter pipeline            gha_sf        op candidates from every source, busy and reserved ways, the S5 row write, way disable, injection                  issue grants, the S2 and S4 op records, the S5 record with entry, hit, victim and wildcard, ECC events, sweep done
tracker and ordered queue        gha_trk       the S2 to S5 op records, decision updates, snoop, data, memory and egress completions                              allocation, chain append, busy and reserved ways, handoff, finalize and wake ops, memory write jobs, deferred messages, recall done and retry requests
coherence decision               gha_dec       the S5 record and the tracker's fields                                                                             the row write, tracker updates, snoop jobs, AR requests, immediate messages, protocol errors
snoop fan-out and gather         gha_snp       snoop jobs, response flits, online mask                                                                            snoop flits, response credits, snoop done with gathered flags, CompAck and SnpResp
back-invalidation and domain     gha_bie       recall done, retry and chained-recall requests, dom_req, end of an exit                                            recall, fill and retry ops, dom_ack, online mask, credit grants
domain exit walk                 gha_bie_walk  accepted DomainExit, buffered and live requests a requester, walk results, row writes                               walk ops, DOM_EXIT, requesters left out of decisions, release of the DomainExit Comp, end of an exit
data buffer and merge            gha_dbuf      inbound data beats, R beats, allocation, slot clear and expect masks                                               data done, CompData beats for egress, W beats with strobes for AXI
AXI4 master                      gha_axi       AR requests, memory write jobs, W data                                                                             AXI4 traffic, R beats, read and write done with errors
egress                           gha_egr       immediate and deferred messages, CompData beats                                                                    response and data flits, message sent
APB registers and error log      gha_regs      APB, error records, ECC events, counter values and marks                                                           register values, overrides, injection, irq
event counters                   gha_evc       event vector, queue levels                                                                                         counter values, high-water marks
debug probe, trigger and trace   gha_dbg       flits and handshakes at the ports, S1 grants, S2 and S3 allocation, S5 record and decision, tracker free, events   register read data, TRIGGER, CHECKER_FAIL and TRACE_DONE pulses
===============================  ============  =================================================================================================================  ======================================================================================================================================================

The common pieces sit in the library: the set index, SECDED encode and decode (both used at S3), pseudo-LRU, the age matrix, a round-robin arbiter, a FIFO and the two RAM wrappers.

A read miss shows how they work together. Ingress buffers the request and offers it when its bank and set are free and a tracker is available. The snoop filter issues it at S1, the tracker allocates an entry at S2, and at S3 the tracker finds no live entry for the line, so the op carries on as head. At S4 the snoop filter misses and picks a free way. At S5 the decision sends the AR job to the AXI master, whose AR register loads directly, writes the new entry for S6, and tells the tracker to wait for the read. R beats land in the data buffer slot of the tracker. After the last beat the tracker hands a CompData job to egress, which reads the slot and sends both beats. The tracker ends on CompAck.

RAMs
----

============  ======================================  ==============================  ======================================================================================
Array         Size (large build)                      Size (small build)              Built from
============  ======================================  ==============================  ======================================================================================
snoop filter  4 banks of 1,024 rows x 959 bits        4 banks of 256 rows x 383 bits  single-port SRAM macros, 16 of 256 x 256 a bank (large), 3 of 256 x 128 a bank (small)
data buffer   2 banks (one a beat) of 128 x 256 bits  2 banks of 32 x 256 bits        1R1W register-file macros, 128 x 64 (large) or 32 x 46 (small)
trace buffer  2,048 x 128 bits                        same                            single-port SRAM macros, 8 of 256 x 128
============  ======================================  ==============================  ======================================================================================

A snoop filter row holds every way and then the pseudo-LRU tree bits (SF_WAYS - 1), which carry no ECC because a flipped bit only changes a victim. A way holds, from bit 0 up, the valid bit, the tag, the presence vector, the owner valid bit and the owner id, followed by 7 SECDED check bits. That is 52 plus 7 bits in the large build and 40 plus 7 in the small one. The wrappers keep arrays of 4,096 bits or fewer in flops. For simulation we use our own models of the macros behind the same wrappers.

The data buffer has one line slot a tracker, so inbound data always has a place to land. A mesh write takes a bank ahead of an AXI R beat, which waits with RREADY low. A beat that has to be combined with bytes already in its slot (the requester's WrData and an owner's SnpRespData, in either order) goes through a small merge queue. It reads the stored beat, overlays the new one byte by byte under the requester's byte mask, which is kept in flops, and writes the result back, so no RAM write mask is needed. The merge queue holds that beat's data credit until it is done. Only a WriteUniquePtl brings byte enables, so the buffer notes at each allocation whether the tracker serves one, and it takes the WrData of any other request as a full line whatever its ``be`` says.

Atomic execution in the data buffer
-----------------------------------

Far atomics run in the data buffer, next to the line they work on. Every tracker also has an operand entry of 256 bits in a third 1R1W RAM behind the same wrapper (128 x 256 bits in the large build, 32 x 256 in the small one), so an operand always has a place to land. We note at allocation which trackers serve an atomic. Their WrData beat is the operand. It goes through the merge queue into the operand RAM, holding its credit until it is written, and it is reported on ``wrdata_done`` after that one beat. Its beat number is kept in flops, and an operand on another beat than the request's address bit 5 is treated like a poisoned one.

The tracker starts an atomic with an execute command and gets a done report back.

==================  =========  =====  =======================================================================================
Port                Direction  Width  Meaning
==================  =========  =====  =======================================================================================
``alloc_atomic``    in         1      with ``alloc_valid``, the new tracker serves an atomic
``ex_valid``        in         1      execute command offered
``ex_ready``        out        1      low while ``ex_trk`` is the pass target of an execute accepted 1, 2 or 4 cycles earlier
``ex_trk``          in         TRK_W  executing tracker, whose slot holds the line and whose entry holds the operand
``ex_opcode``       in         4      AtomicStore, AtomicLoad, AtomicSwap or AtomicCompare
``ex_atomic_op``    in         3      operation of AtomicStore and AtomicLoad
``ex_size``         in         3      log2 of the field size in bytes
``ex_offset``       in         6      address bits 5 to 0 of the field
``ex_keep``         in         1      leave the value unchanged and report err
``ex_pass``         in         1      write the new line into the successor's slot
``ex_pass_trk``     in         TRK_W  successor tracker
``ex_done_valid``   out        1      execute done, five cycles after its accept
``ex_done_trk``     out        TRK_W  tracker of that execute
``ex_done_err``     out        1      the value was left unchanged
``ex_done_dirty``   out        1      the line holds an owner's dirty data
``ex_done_failed``  out        1      the line came from a failed memory read
==================  =========  =====  =======================================================================================

The ALU (``gha_dbuf_alu``) has three stages behind the RAM read.

=====  ======================================================================================================
Cycle  Work
=====  ======================================================================================================
t      command accepted, target beat of the slot and the operand read (the other beat too, for a pass)
t + 1  align: old field, operand and swap value shifted down to bit 0, sign-extended for SMAX and SMIN
t + 2  operate: 64-bit add through a carry tree, 65-bit signed compare in two 32-bit halves (zero-extended values for UMAX and UMIN), 128-bit equality, logic ops
t + 3  insert: compare halves joined, result chosen, shifted to its lanes and merged into the old beat under the lane mask
t + 4  new beat written into the slot or the successor's slot, old value written into the operand entry
t + 5  done report to the tracker with err, dirty and failed
=====  ======================================================================================================

The synthesis builds a ``+`` as the smallest adder that its estimate lets through, which in the operate stage is a ripple chain of full adders, and 32 of those in a row already take most of the cycle. The sum is therefore written out as a Kogge-Stone carry tree of six levels, which the synthesis optimizes like any other logic but does not turn back into a chain. The compare keeps ``<`` on two 32-bit halves side by side, and insert joins them: when the sign bits (bit 64) differ the negative value is the lower one, otherwise the high halves decide unless they are equal. No carry or compare chain in the ALU is longer than 32 bits, and its latency is unchanged.

The old value is the old field at its byte lanes with every other byte zero (for a compare, the target's own N bytes). A read on client A of an atomic tracker returns it from the operand entry instead of the slot, so egress sends the one-beat CompData the way it reads any beat.

When the successor is a well-formed atomic, the command asks for a pass. The new beat, the other beat of the line and the line's poison, dirty and failed flags are then written into the successor's slot at t + 4. A successor accepted at t + 3 cannot read that write yet, so it takes its old beat from the ALU's insert register, and its other beat from the copy that travels beside the ALU. That forward is the loop of a run, one atomic every three cycles, and ``make test-unit-dbuf`` checks the three-cycle spacing of every forwarded member. For example, four AtomicLoad ADD to one counter, with operands in and offered at once, are accepted at t, t + 3, t + 6 and t + 9. A successor offered one, two or four cycles after its predecessor is held off with ``ex_ready`` low for a cycle or two, because its slot read would miss the write and at t + 4 the insert register may already hold another result. From t + 5 on it reads its slot.

An atomic's line can come from memory and from an owner in either order. An R beat is not written once the owner's SnpRespData of that beat has been decoded, so the owner's data stays. Owner data marks the line dirty, and an R error marks it as a failed read unless owner data replaces it. Both flags and the beat poison travel with a passed line. A poisoned operand, a poisoned or failed line and the tracker's keep flag each leave the value unchanged and set err in the done report, and a poisoned or failed line also poisons the CompData beat of the old value.

The execute must never wait once it is accepted, because a run's forward depends on its fixed timing. It reads ahead of every other client of the banks and the operand RAM, and an offered execute already keeps client A off both and client B off its banks, so that neither ready signal waits for the execute's own checks. Its writes at t + 4 have the banks to themselves. Merge writes and R beats wait for a cycle, and a mesh beat that would write the same bank goes round through the merge queue, which we know a cycle ahead from the operate stage. A WrData beat without byte enables is the one exception. It stays direct and its write is dropped, since it carries no bytes and its SnpRespData would also go direct and could overtake it in the queue. Without atomics in flight, none of this changes a cycle of the other flows.

=================================  =========================================================================================
Check                              Result
=================================  =========================================================================================
``make formal``                    ``gha_dbuf_alu.add``, ``.logic``, ``.minmax``, ``.swap`` and ``.compare`` prove the ALU against a reference expression for every operation and size, the forward included, and ``gha_dbuf_alu_checker`` asserts the same in simulation
``make test-unit-dbuf``            every operation and size at its edges, runs that pass the line with forwards and held-off executes, poisoned operands and lines, owner data over memory data in both orders, and runs beside random mesh and R traffic
``make synth-unit UNIT=gha_dbuf``  the clock is met by both figures, by the estimate with 16.6 ps to spare (from the execute stages to ``ex_ready``) and by the ideal clock with 150.9 ps and no failing endpoint. The ALU's worst ideal-clock path ends in the operate stage's sum with 290.3 ps to spare. The unit has 78,878 cells, 16,620 registers and 14,306 um2 of area. With a 64-bit ``+`` the sum missed the ideal clock by 52.3 ps (three endpoints, a ripple adder 40 cells deep), and with two 32-bit ``+`` halves side by side, the high half summed for both carries and picked at insert, by 96.9 ps (six endpoints). The low half alone, registered with its carry, missed by 77.4 ps, so registering the halves in two stages would not have closed the ALU either
=================================  =========================================================================================

Debug unit
----------

The debug unit watches the block and never drives it. It is split into ``gha_dbg_core``, which holds the probe network, the comparators, the trigger engine and the trace buffer, and ``gha_dbg_regs``, which holds the settings and reads the status back. Its only outputs are the read data of its own registers and three interrupt pulses into ``gha_regs``, and every net it watches gains one tap flop as its only new load, so arming it cannot change the timing or the logic of a functional path. ``gha_regs`` stays the one APB slave. In the first cycle of an access to the upper half of the window it raises ``dbg_reg_read`` with the word address, and the debug unit answers with read data and a mapped flag in the same cycle, in time for the registered read multiplexer. A write arrives as ``dbg_reg_write`` in the cycle the access completes, like every other write.

A sample moves through a fixed pipeline, so every result has a fixed cycle.

=======  =============================================================================================================
Cycle    Work
=======  =============================================================================================================
t        signals at their source (port, S1 grant, S3 chain result, S5 record, tracker free)
t + 1    tap flops, probe groups formed from them
t + 2    first multiplexer level, one of four groups in each quarter of every lane
t + 3    lane registers, events lined up and chosen
t + 4    comparator matches registered, trigger engine step, trace entry built
t + 5    entry stored, capture end decided
t + 6    RUNNING low and DONE high when the capture ended on sample t
=======  =============================================================================================================

The lane select travels down the tree with its sample, so a change of DBG_LANE_SEL never splices two groups. Allocation happens at S2 but is shown at S3 with its chain result, so its fields wait one extra flop. A tracker free shows the opcode and requester of the freed entry, which we keep in a small copy (opcode, requester and a recall bit per tracker) written from the allocation taps. We left the line out of that copy because 128 lines would make it a memory of 5,376 bits, and TRK_ALLOC gives the line by HTID.

The event vector of the event counters mixes events that are seen in their own cycle with events that come out of a register one cycle late. We give the early ones one more flop so that every event meets the sample of the cycle it happened in.

The trigger engine has to finish one step per cycle, because its state and counters feed back into the next sample. The two counter hits are 32-bit compares and too slow to sit in front of the branch conditions. We evaluate the current state's four branches for all four values of the hits at once and choose among the four outcomes with the real hits at the end, so the compares run in parallel with the conditions. ARM is delayed by four flops so that it reaches the engine together with the first sample taken after the write.

START and STOP each launch a marker into a five-stage shift register that reaches the store stage together with the sample of the cycle they apply to. A capture therefore ends exactly six cycles after its last sample whatever the reason, and the latency in DBG_INFO is a fixed property of the pipeline rather than a counter. The trace RAM is single-port and a write leaves its read port unchanged. When a store writes the entry that the read window shows, the window takes the entry from a bypass register, so the window is right from the cycle RUNNING falls without a read of the RAM. The window reads the RAM only while no capture runs, after a write of DBG_TRACE_RD_PTR or a read of the last window word.

Budgets
-------

Cycle time. The target is 480 MHz on ASAP7 at the slow corner (2,083 ps), which holds about 12 logic levels or two fast 32-bit adds. Synthesis builds a written ``+`` as small as its estimate allows, though, and a ripple chain of 32 full adders takes most of the cycle, so a wide add that has to be fast is written out as a carry tree (the ALU's sum, see Atomic execution in the data buffer). The widest jobs are split across stages: the address compare against every tracker at S2 with its reduction at S3, the syndromes and correction at S3 on the RAM outputs, and tag match with victim choice at S4. The 48-bit event counters are built as two 24-bit halves with a registered carry. Each counter registers the event it selects and shows its count plus that registered event, and each half keeps its successor in flops beside it, so the shown value is a choice between registers and a read sees every event up to the cycle before its access phase. A counter adds an event one cycle after it happens. The inbound port events, the AXI events and the pipeline's own events already come out of a register a cycle late. The events that arrive in their own cycle get one flop in ``gha_top`` before the counters: the decision outputs (RECALL, CHAIN_APPEND, HANDOFF and STASH_DROP), ERROR, TRK_FULL, and the outbound flit events (SNP_SENT, FWD, RSP_SENT, DAT_SENT, COMP_STALE and STASH_SNP), which come straight from the output registers. The trigger engine takes the event vector without that flop and lines the events up itself.

Ideal-clock paths. The ideal-clock figure of ``make synth-large`` times the netlist as synthesis leaves it, with every wide net unbuffered, so many of its failing paths only need the buffers that layout adds. To tell these from paths whose logic is too deep, we count every stage that drives 16 loads or more at 100 ps (about one cell and one level of buffers) and the stage behind it at no more than 60 ps. A path that still misses the period is logic depth, and the others are limited by wide nets. The table lists every path that fails the ideal-clock figure in ``make synth-large`` on the RTL with the one-prefix close pick, nine in all. A row gathers the failing endpoints in one unit that start from one register group or port, and gives the figures of its worst endpoint. The cells and wide nets were read from that endpoint's path in the synthesized netlist, and ``make synth-paths-large`` writes the rows from the last ``make synth-large``.

==  ===============================================  ====================================================  =========  =========  =====  ========================  ==========================  ===========
#   From                                             To                                                    Slack      Endpoints  Cells  Nets of 16 loads or more  Slack, wide nets at 100 ps  Cause
==  ===============================================  ====================================================  =========  =========  =====  ========================  ==========================  ===========
1   ``s_apb_pstrb``                                  ``u_evc``: counter halves and their successors        -184.5 ps  530        9      66, 18, 69, 62, 44        +621.1 ps                   wide nets
2   ``u_ingress.read_ptr_reg``                       ``u_walk``: the redo queue, ``set_next_reg``,         -142.9 ps  17         35     73, 26, 21                +171.8 ps                   wide nets
                                                     ``flight_reg``
3   ``u_ingress.read_ptr_reg``                       ``u_ingress``: ``count_reg``, ``entry_valid_reg``,    -131.7 ps  132        36     73, 26, 21                +183.0 ps                   wide nets
                                                     ``read_ptr_reg``
4   ``u_ingress.read_ptr_reg``                       ``u_sf``: ``s2_set_reg``, ``s2_line_reg``             -116.6 ps  42         35     73, 26, 21, 18, 18        +213.5 ps                   wide nets
5   ``u_sf.s5_valid_reg``                            ``u_trk.u_chain``: the entries' ``next_reg``,         -88.6 ps   200        32     19, 136, 130, 52, 52, 25  +620.0 ps                   wide nets
                                                     ``next_save_reg`` and ``has_next_reg``
6   ``s_rsp_htid``                                   ``u_bie``: the fill queue's store and pointers        -64.1 ps   479        22     17, 16                    +2.6 ps                     wide nets
7   ``s_rsp_htid``                                   ``u_trk.u_chain``: the wake queue's read pointer      -61.8 ps   5          21     17, 16, 57, 77            +313.7 ps                   wide nets
8   ``u_sf.s5_owner_reg``                            ``u_snp``: ``expect_cnt_reg``, ``credit_reg``,        -55.7 ps   12         33     16, 57, 19                +74.6 ps                    wide nets
                                                     ``cur_valid_reg``
9   ``u_dbuf.u_exec.u_alu.align_operand_field_reg``  ``u_dbuf.u_exec.u_alu``: ``operate_sum_reg``          -5.6 ps    1          36     none                      -5.6 ps                     logic depth
==  ===============================================  ====================================================  =========  =========  =====  ========================  ==========================  ===========

The close pick of the tracker chains has left the list. Before the one-prefix pick it was the one path too deep in logic alone, at -136.1 ps over 207 endpoints (``close_trk_reg``, ``close_above_reg`` and the closing flags): 40 cells from an entry's opcode register through its ready term, the two lowest-entry picks over 128 entries and the index select, with no net on it driving more than six loads. Synthesis builds it differently from run to run. In ``make synth-large`` on the release 1.1 RTL, read with ``make synth-paths-large``, the close pick misses by 229.7 ps at 211 endpoints, over 30 cells with nets of 18, 50 and 70 loads, and it passes with +509.8 ps once those are counted. In ``make synth-unit UNIT=gha_trk_chain``, with the unit's ports at the mesh budget, the pick from the ``ready`` port of the release RTL took some 20 AND cells in a row and missed by 237.4 ps, and with the kept prefix and the one-hot register no path of the pick fails there. An earlier attempt to pick from ``ready`` registered a cycle earlier also removed the path, but it adds a cycle to every close, and with it to the start of every successor woken by a free. A request behind a WriteUniqueFull already sends its first message 16 cycles after the B, the limit of the interface specification (section Latency), so by our reading that attempt would miss it, although no run of it on that case is recorded. It also cost up to 1.1 points of the full-cache R-channel figures and was not kept. The one-prefix pick keeps the close in the cycle after ready. The keep matters: the same RTL without it, in ``make synth-large``, had the close pick fail again at -122.9 ps over 88 endpoints (26 cells, from the opcode registers into ``close_above_reg``), in a run that failed the ideal clock at -466.5 ps over 3,703 endpoints.

Row 9 is now the only one that is logic depth. The ALU's 64-bit sum misses by 5.6 ps at a single endpoint, where the release 1.1 run of the same data buffer RTL had no failing ALU path, so this is the run-to-run spread of synthesis rather than a change of the ALU. Row 6 passes by only 2.6 ps once its wide nets are counted.

The run before the carry tree failed the ideal clock at 1,601 endpoints, worst -348.6 ps (``s_apb_pstrb`` into the event counters), with the ALU's sum at -73.2 ps (six endpoints). With the carry tree the ALU left the list, but synthesis spends the time it frees on area elsewhere. The whole design then had 8,446 fewer cells, although the data buffer alone had 826 more in its unit run, and the paths from the slot of the data buffer's merge queue head (``m_slot_reg``), which passed before, led the list at -553.5 ps. In the run above they do not fail.

Snoop filter stages. Most of S3 goes into choosing the row and checking it. The S2 read leaves a one-hot flag for its bank, and each RAM wrapper keeps the tile row of its last read one-hot, so the row select at S3 starts from registers and has no decode in front of its wide fan-out. A way's corrected and uncorrectable flags are read from its 7-bit syndrome in a table of the syndromes that name a single bit (the data columns and the seven check bits), rather than ORed from every column compare. At S4 the victim choice makes one pseudo-LRU pick for each class of candidate (free, clean, idle and live ways) in parallel, and the class order then only chooses among finished picks. The victim's line, presence and owner are selected by the picks of the three held classes alone, so a free way or an empty pick gives zero fields without a gate behind the select. The issue stage builds the op's fields as an AND-OR of its grants, which exclude each other, and takes the bank of the promised write slot from each source's own set. The decision's write command is registered at S5 as it arrives, and the entry's valid bit clears its other fields at S6, just before the check bits are computed. That gate is the one piece of the write that sits at S6 rather than S5. ``make synth-unit UNIT=gha_sf`` meets the clock by both figures (+50.8 ps by the estimate, +3.8 ps by the ideal clock with no failing endpoint), and in ``make synth-large`` no path that fails the ideal-clock figure starts or ends in the filter.

Unit boundaries. A unit run of synthesis (``make synth-unit``) leaves a path from an input port to a register 70% of the period and a path from port to port 40%, because the neighbours on both sides get their share. Where such a path starts at a neighbour's register in the whole design we still keep it short in the unit. The snoop fan-out decides its job table read from the job it already holds, since a new job can only bypass an empty queue. The back-invalidation engine holds a retry report for one cycle in a stage register before it enters the queue, and the staged report already counts as the tail, so the order and the cycle of every retry are unchanged. The data buffer looks up the poison of both write sources before it knows which one completes the message. The decision table knows from the entry alone whether a ReadUnique from memory or an Upgrade snoops, so the row write does not wait for the snoop mask. The request pick of ingress is the exception. An op at S2 can come from any source, so the set interlock against it can only be checked when the set arrives, and the check, the QoS and age pick over the 16 heads and the output multiplexer of about 70 bits share the cycle.

Ops. A read miss needs one op from a cold snoop filter. In steady state every miss brings one line into the caches, so one line must leave, either by an Evict op (which frees its way) or by a victim recall (whose fill op writes the new entry). A miss therefore costs two ops on average, never three, and at 0.5 misses a cycle the single pipeline carries one op a cycle. The full-filter test throughput_full_sf, run by make figures, measures the R channel 99.6% busy in the large build.

Trackers and reads. A tracker lives from allocation to CompAck, some 180 cycles against a 150-cycle memory, so a full-rate read stream keeps about 90 trackers and 75 reads in flight against 124 trackers open to requests and the limit of 96 reads. A recall lives for a snoop round trip plus one op, so 10 to 20 are live in steady state, drawn from the shared pool beyond the four reserved ones.

Hot line. A single handoff (a lone ReadUnique served by a forward) costs the request's trip, 6 cycles in the home, the snoop's trip, the owner's delay and the data's trip. A handoff inside a chain costs the CompAck's trip, at most 5 cycles in the home, and the same snoop, owner and data terms. Sixteen requesters waiting on one line are therefore all served within 16 single-handoff latencies, with about one cycle of margin a handoff.

Data path. The data buffer takes one R beat and sends one mesh beat every cycle through its two 1R1W banks.

Layout
------

``make pnr`` takes each build from its synthesis netlist to GDS with the OpenROAD flow scripts on their ASAP7 platform. It first runs the synthesis target of the build at 2,083 ps, then floorplan, macro placement, placement, clock tree, global and detailed route, fill and the final report, with four threads, in ``$(BUILD_DIR)/pnr-small`` and then ``$(BUILD_DIR)/pnr-large`` (``make pnr-small`` and ``make pnr-large`` run one build, ``make pnr-unit UNIT=gha_sf`` one unit). The settings are in ``syn/layout/config.mk``. The constraints in ``syn/layout/gha_layout.sdc`` read the synthesis constraints, so layout times every port with the same minimum and maximum delays as synthesis, counted from the clock as described below.

==========================  ====================================  ======================================================================================
Setting                     Value                                 Why
==========================  ====================================  ======================================================================================
corners                     WC (SS, 0.63 V) and BC (FF, 0.77 V)   setup is closed at WC and hold at BC, the RAM macros have one timing view for both
core utilization            50% small, 60% large                  the large build is mostly RAM, and both leave rows about three times the cell area
placement density           0.60                                  the platform's value
macro halo                  2 um, 5 um in the large build         keeps the rows off the macro edges without wide channels
RAM macros                  the masters found in the netlist      the PDK has no GDS of them, so the merge keeps them as empty cells
reset                       untimed until clock tree synthesis    see below
port delays                 from a register at the mean arrival   see below
macro pin columns           midway between M5 tracks              see below
==========================  ====================================  ======================================================================================

The reset reaches every register from one port, and until placement buffers it, it is a single net with some 30,000 loads in the small build. Timed at that point, it would steer the floorplan's and placement's repair toward a net that they are not meant to build yet. The layout constraints therefore leave its input delay out, and a hook (``syn/layout/reset_budget.tcl``) reads the synthesis constraints again at the start of clock tree synthesis. From there on the reset has its synthesis budget, and the clock tree step's repair, global route and the final report time it like any other input.

Each port budget of the synthesis constraints is the share of the period taken outside the block, counted from the clock edge at the neighbour's register. In the tiled part of the chip that register sits as far down a clock tree like ours as our own registers do, so layout counts the insertion delay of the tree on both sides of every port. The delays, in shares of 2,083 ps, are:

=================================  ================  ===============  ================  ===============
Ports                              Input, maximum    Input, minimum   Output, maximum   Output, minimum
=================================  ================  ===============  ================  ===============
mesh (every port not named below)  30% (624.9 ps)    5% (104.2 ps)    30% (624.9 ps)    0
AXI4 master                        40% (833.2 ps)    5% (104.2 ps)    40% (833.2 ps)    0
APB4 slave and ``irq``             50% (1,041.5 ps)  5% (104.2 ps)    50% (1,041.5 ps)  0
``rst_n``                          20% (416.6 ps)    5% (104.2 ps)    none              none
=================================  ================  ===============  ================  ===============

Until the clock tree is built the clock is ideal, and every delay counts from the clock edge itself, as in synthesis. Right after the tree is built, a hook (``syn/layout/port_reference.tcl``) takes the slow-corner arrival of the clock at every register and RAM clock pin and picks the register whose arrival is nearest the mean. It reads the synthesis constraints again with that register as ``port_reference``, and from then on every input and output delay counts from the clock's arrival at that register (``-reference_pin``), at each corner with that corner's tree. The hook then runs the repair of the clock tree step, which the config takes out of the step itself so that it cannot pad the inputs for hold against the ideal edge first. The register stays the reference to the end of the flow, and its name is written to ``4_port_reference.rpt`` in the build's reports.

For example, an APB input of the small build launches at the reference's arrival plus 1,041.5 ps at WC, and its capturing register sees its own arrival one period later. Its hold check at BC starts from the reference's BC arrival plus 104.2 ps. We use a register rather than one latency on a virtual clock because the tree's delay at BC is little more than half of that at WC (a mean arrival of 184.6 ps against 335.6 ps in the small build), and one latency would be wrong by the difference at one of the corners. A unit without a clock port has no tree and no registers, so its ports keep the ideal edge through the virtual clock.

Two more hooks write the figures that the flow does not report by corner. After detailed route, ``syn/layout/route_check.tcl`` counts the unrouted signal nets and the antenna violations, and after the final report ``syn/layout/corner_report.tcl`` writes setup and hold slack for each corner, the worst setup slack at WC and hold slack at BC of the input, output and APB port paths, the clock's arrival at the port reference and its mean over all clock pins at both corners, and the cell and macro counts and areas. ``syn/layout/layout_report.py`` reads these and the router's DRC report, adds the run time and the peak memory from the step logs, and prints the summary into ``summary.txt`` of the build's folder. The target fails when the flow fails, when a report or one of its lines is missing or cannot be read, when a slack figure has no constrained path behind it, when a port delay of the final constraints does not count from the port reference in a block with clocked registers, when a net is unrouted or a DRC violation remains, or when setup or hold is negative at WC or at BC.

The routed netlist of the small build, which the equivalence and gate-level checks read, is written to ``$(BUILD_DIR)/pnr-small/results/asap7/small/base/6_final.v``. The same folder holds the GDS (``6_final.gds``), the DEF, the SDC and the extracted parasitics (``6_final.spef``).

The figures below were measured by ``make pnr-small`` and ``make pnr-large`` on the 8-core machine shared with other jobs (load average between 20 and 60), so the run times are long for the size. The small build was laid out on the RTL before and after the timing changes of the tracker and the snoop filter, the first time with four threads and the second with two. The large build was laid out before them. Timing is read after extraction of the routed wires, setup at WC and hold at BC. Cells are the logic, buffers and clock tree, without fillers, decaps and taps.

=============================  ====================  ====================  ==============================================
Figure                         Small build, before   Small build, after    Large build, before, 2 um halo
=============================  ====================  ====================  ==============================================
setup worst slack, WC          +379.1 ps             +370.9 ps             not extracted, +42.2 ps after global route
setup total negative slack     0                     0                     not extracted, 0 after global route
hold worst slack, BC           +11.2 ps              +13.6 ps              not extracted, no violation after global route
core area                      97,689 um2            97,976 um2            408,919 um2
utilization                    52.2%                 52.0%                 63% (the flow's design area)
cells                          158,813               158,299               475,660
macros                         32                    32                    85
DRC violations                 0                     0                     1,116
antenna violations             0                     0                     0
unrouted nets                  0                     0                     0
run time                       15.6 min              31.8 min              90.8 min, up to the failed final report
peak memory of a step          2.7 GB                2.7 GB                7.1 GB
=============================  ====================  ====================  ==============================================

The large build with a 2 um halo did not close. Detailed route stopped with 1,116 violations (613 metal spacing, 181 end-of-line spacing, 154 end-of-line keep-out, 86 corner spacing, 76 shorts and 6 cut spacing), almost all on M4 at the pin edges of two groups of 128 x 64 register files, the data buffer's beside the right edge of the die and the AXI line stores in the middle. The shorts stop extraction, so the final timing report was not written. The config now gives the large build a 5 um halo. A run with it reached global route, where the repair ended at +74.3 ps of setup slack and +0.2 ps of hold slack by the global-route estimate. A later run with it to the end still left 718 violations at the same pin edges, which the macro hook below removes.

Every RAM macro of the PDK has its signal pins in one column of M4 at one edge, 24 nm wide on a 144 nm pitch. In the register files the M4 between that column and the macro's own M4 obstruction, which starts 100 nm in, is left open, and the power rails start in it at 48 nm. The macro placer sets a macro's x to any nanometre, so the pin column lands wherever it does against the M5 tracks (48 nm pitch). When a track runs within a few nanometres of the column's centre, the router reaches the pins by V4 vias and short M5 stubs on that one track, and the stubs of neighbouring pins short and crowd each other. This is where the violations of the data buffer and of the large build were. In the data buffer's run on the RTL before the atomic path (``make pnr-unit UNIT=gha_dbuf``), 722 of its 731 violations sat at the two register files (of eight) whose pin column was 3 and 4 nm from a track. In the large build's run with the 5 um halo (``make pnr-large``), 717 of its 718 were at three register files 4, 7 and 14 nm from a track, and none at the ten others.

A hook run after macro placement (``syn/layout/macro_align.tcl``) therefore moves every macro along x by less than half a track, so that its pin column sits midway between two M5 tracks and the router reaches the pins on M4 from outside the macro. It also blocks V4 over the open strip from 36 nm to 100 nm inside the pin edge. In a run with the move alone, one via dropped there from the inner M5 track left an M4 patch on a VSS rail. The blockage keeps 36 nm from the pins, more than the V4 spacing, so that vias on the outer track stay legal. The data buffer's figures below were measured by ``make pnr-unit UNIT=gha_dbuf`` with three threads and the large build's by ``make pnr-large`` with four and its 5 um halo, both on the RTL with the atomic path (twelve register files of 128 x 64 in the data buffer).

=====================  ===================================  ====================================  ====================================
Figure                 Data buffer, pins moved              Data buffer, pins moved, V4 blocked   Large build, pins moved, V4 blocked
=====================  ===================================  ====================================  ====================================
DRC violations         3 on M4 (1 short to VSS, 1 metal     0                                     0
                       spacing, 1 end-of-line spacing)
antenna violations     0                                    0                                     0
unrouted nets          0                                    0                                     0
setup worst slack, WC  not extracted, the short stops it    +123.1 ps                             +55.9 ps
setup total negative   not extracted                        0                                     0
hold worst slack, BC   not extracted                        +16.1 ps                              +15.8 ps
utilization            not reported                         56.3%                                 62.0%
cells, macros          not reported                         97,723, 12                            467,076, 85
run time               7.2 min, up to the failed report     4.8 min                               46.0 min
peak memory of a step  1.7 GB                               1.6 GB                                7.0 GB
=====================  ===================================  ====================================  ====================================

The large build in that table was laid out on the RTL before the tracker, decision and ingress parts of far atomics. On the final RTL, with the same settings, ``make pnr-large`` routed with 0 DRC violations, +99.6 ps of setup slack at WC and +14.9 ps of hold slack at BC (516,986 cells, 89 macros, 62.1% utilization, 23.9 min), and ``make pnr-small`` with 0 violations, +216.4 ps and +16.6 ps (180,741 cells, 38 macros, 52.1%, 6.8 min).

With the ports counted from the port reference, the repair of the clock tree step finds no hold violation in either build, and the repair after global route pads only the few endpoints that the routed clock leaves short of hold or close to it, so the layouts hold some hundreds to a thousand hold buffers (480 by ``make pnr-small`` and 1,062 by ``make pnr-large`` on the current RTL) where they held over ten thousand when every port counted from the ideal edge. The worst setup path of the large build is then an internal path, with every port path passing by more than 200 ps at WC. The figures of both builds are in the README (Timing and layout). The reference is picked with the tree's placement estimate, so after routing it can sit up to some 20 ps off the mean, which moves the port slacks by as much.

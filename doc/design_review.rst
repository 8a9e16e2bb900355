Galago-HA design review
=======================

The plan was reviewed before design work by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported the faults they could show. Each was fixed in the plan, and each fix has a test or run that shows it. A second review of the settled protocol found six more cases, listed in the second table. The far atomics, the first addition after release 1.0, were reviewed the same way across their meeting points with chains, recalls, the data buffer, errors and the latency budget, and the third table lists those cases. Cache stashing, the second addition, was reviewed the same way through chains, recalls, the data buffer, errors, the overrides, domain exit and the budgets, and the fourth table lists its cases with their tests. Tests live in ``dv/tests/cases``.

Plan review
-----------

===  ======================================================================================================================================================================================================================================================================  ========  ==============================================================================================================================================================================================================================================================================  ============================================================================================================================================================================================
No.  Failing case                                                                                                                                                                                                                                                            Severity  Fix                                                                                                                                                                                                                                                                             Test or run
===  ======================================================================================================================================================================================================================================================================  ========  ==============================================================================================================================================================================================================================================================================  ============================================================================================================================================================================================
1    Owner X in M sends WriteBack, and R's ReadShared is forwarded to X first. X answers from its WriteBack buffer and R gets S. The WriteBack then finds X no longer owner and gets CompStale, so memory keeps the old data and the write is lost when R drops its S copy.  critical  A forward answered from a WriteBack buffer passes the line dirty (R gets O), and the final entry makes R the owner and removes X.                                                                                                                                               dv/tests/cases/wb_cross_snoops, with every load and the final flush checked by the reference model
2    R is the only sharer and sends Upgrade. No snoop goes out, ack_cnt is 0 and no later op runs, so the entry keeps R as a plain sharer while R writes in M. A later reader gets stale data from memory.                                                                   critical  The S5 decision writes the final entry whenever the flow sends no snoop.                                                                                                                                                                                                        dv/tests/cases/ack_count_zero
3    A chain head with no successor retires on CompAck in the cycle in which a new request for its line is appended behind it. The link is never read and the new request hangs.                                                                                             critical  A tracker closes first (out of the address match) and is freed one cycle later, waking any successor appended up to the closing cycle. A new request always reads its set, so an unmatched one starts as head.                                                                  dv/tests/cases/compack_same_cycle, and the chain checker bound in every run
4    Requester 2's older ReadUnique of a line waits behind a head blocked on its bank, and requester 9's later ReadUnique of the same line is an eligible head and overtakes it. QoS promotion does the same.                                                                major     On arrival a request notes every older buffered request for its line and waits until they have issued. The pick masks blocked heads before it applies age.                                                                                                                      the arrival-order check in every top-level test, dv/tests/cases/hot_line, dv/tests/cases/blocked_head_pool
5    A WriteUniqueFull invalidates sharers 4 and 6 with acks to the home. B returns and Comp reaches the writer while cache 6 still holds the old line, so a flag written next is seen before the new data.                                                                  major     The Comp of a WriteUnique or a clean request leaves only when B and the last snoop answer are both in.                                                                                                                                                                          dv/tests/cases/write_unique_outcomes, dv/tests/cases/slow_snooper_flag
6    The snoop filter RAM keeps old rows through a reset, or random bits at power-on. After a mid-traffic reset a request is forwarded to a cache that no longer holds the line, and random rows become permanent wildcards.                                                 critical  A reset sweep writes every row empty with valid check bits, and no port takes a transfer before it ends.                                                                                                                                                                        dv/tests/cases/reset_mid_traffic, dv/tests/cases/random_init, dv/tests/cases/reset_alone, dv/tests/cases/reset_first_cycle
7    An exiting requester still holds a credit and sends ReadShared after the last clean pass of the walk. Its new E line survives the exit, and later forwards go to an offline cache.                                                                                      critical  DomainExit is the requester's last request, any write of its bit during the exit starts another pass, and the exit ends only when no live tracker names it.                                                                                                                     dv/tests/cases/dom_exit_traffic (reads still in flight at DomainExit, three seeds) and dom_exit_errors (requests after DomainExit)
8    An uncorrectable way hides an exiting requester's dirty line. The walk cannot name the line and the wildcard broadcast skips offline requesters, so the dirty data is lost.                                                                                             critical  Rule 6: an exiting requester writes back or evicts its E, M and O lines first, so its WriteBack into a wildcard set triggers the broadcast while it is still online. The walk also recalls each wildcard way it meets by broadcast, for the line its stored tag names.          dv/tests/cases/dom_exit_ecc
9    Every way of a set holds a line with a live tracker, or 15 ways are disabled and the last is busy. The miss retries forever and its requester starves.                                                                                                                  major     The oldest waiting miss takes a busy way anyway, through a recall ordered behind that line's head. The disable mask is ignored in a set with no enabled good way, and waiting misses are served in age order.                                                                   dv/tests/cases/recall_same_cycle, dv/tests/cases/random_recall, dv/tests/cases/all_ways_busy, dv/tests/cases/ways_disabled_busy
10   With a full snoop filter every miss needs a recall. Four recall trackers and two banks cap the R channel near 50%, and the plan's bank arithmetic was off by a factor of two.                                                                                           major     Four banks, a recall of an idle victim starts from the miss's own S5, recalls may use the shared pool, and the budget is counted in ops a miss.                                                                                                                                 dv/tests/cases/throughput_cold and throughput_full_sf (make figures)
11   On a hot line each handoff cost a finalize pass and a wake pass, and appended requests held the set interlock. The 16th ReadUnique took 234 + 16D cycles against a limit of 144 + 16D.                                                                                  critical  One handoff op writes the head's final entry and decides for the successor. It issues straight from the response port on the last of CompAck and the owner's SnpResp, so the next snoop leaves within 5 cycles of that answer, and appended requests drop the interlock at S3.  dv/tests/cases/hot_line (make figures)
12   The oldest ingress head fails the set interlock 5 cycles in 6, and walk ops above new requests take every free slot of a bank, so other addresses wait.                                                                                                                 major     The pick masks candidates that fail bank or set checks before it chooses. Walk ops sit below new requests with one slot in four.                                                                                                                                                dv/tests/cases/random_contention, dv/tests/cases/hot_line_mixed, dv/tests/cases/dom_exit_traffic (an exit under traffic)
13   The 128-entry address match with allocation at S2, and SECDED with tag match and victim choice at S4, each need 18 to 20 logic levels against about 12 in a cycle.                                                                                                      major     The address compare is at S2 and its reduction at S3, the syndromes at S3 on the RAM outputs, and correction, tag match and victim choice at S4.                                                                                                                                synthesis of each unit (make synth-unit) and of the whole large build (make synth-large), met by the estimate with placed wires; the ideal-clock figure still fails, listed in the known issues
===  ======================================================================================================================================================================================================================================================================  ========  ==============================================================================================================================================================================================================================================================================  ============================================================================================================================================================================================

Second review
-------------

===  ====================================================================================================================================================================================================================================================================================================================================================================================================================  ========  =======================================================================================================================================================================================================  ===============================================================================================================
No.  Failing case                                                                                                                                                                                                                                                                                                                                                                                                          Severity  Fix or reason for none                                                                                                                                                                                   Test or run
===  ====================================================================================================================================================================================================================================================================================================================================================================================================================  ========  =======================================================================================================================================================================================================  ===============================================================================================================
S1   Egress queues hold tracker indices and read a message's fields from the tracker entry when they send it. A stale WriteBack's tracker has nothing to wait for and ends at once while its CompStale still waits for a response credit. A new request takes the same entry, and the queued CompStale then leaves with the new request's target and transaction id, so one completion is lost and another is sent twice.  critical  A tracker ends only when every message it owes (Comp, CompStale, DBIDResp, CompData) has left on the port.                                                                                               dv/tests/cases/random_traffic (outbound credit stalls) and the tracker checker
S2   X's WriteBack buffer answers a SnpFwdShared and passes the dirty line to R, which then writes it. A wildcard broadcast then reaches both. R answers with the new data and X answers from its buffer with the old data, and the old data can reach memory last.                                                                                                                                                        critical  Rule 3 is extended: once an eviction buffer has answered a snoop, the line counts as invalid there and later snoops get an answer without data.                                                          the cache models obey the extended rule, dv/tests/cases/wildcard_after_buffer
S3   With full caches and a full snoop filter a read miss needs up to three ops. At 0.45 misses a cycle that is 1.35 ops a cycle, and one pipeline issues one op a cycle.                                                                                                                                                                                                                                                  major     The case does not hold. A line leaves the caches by an Evict or by a recall, not both, so a miss costs two ops and one pipeline suffices.                                                                dv/tests/cases/throughput_full_sf, 99.5% busy (make figures)
S4   A miss needs a way and every candidate is busy, so its recall joins the tail of the victim line's chain. A request already waiting in that chain is itself a miss that needs a way of the same set, so the two wait for each other.                                                                                                                                                                                   critical  The recall is linked directly behind the current head of the victim's chain, ahead of waiting requests, reads the entry when it becomes head, and sends no snoop if the way no longer holds the victim.  make model (pipeline model), dv/tests/cases/random_recall
S5   A WriteUniquePtl finds an owner in E. The plan sent SnpCleanInv and waited for the owner's data to merge, but a clean owner has no dirty data to send, so the write hung.                                                                                                                                                                                                                                             critical  A clean owner answers SnpCleanInv without data. The home then writes only the requester's bytes with their strobes, and merges over the owner's line only when dirty data comes.                         dv/tests/cases/write_unique_outcomes
S6   The mesh picks the slice from a hash of line-address bits, so within one slice some low line-address bits can be constant. With a plain low-bit set index those lines fall into a few sets and one bank.                                                                                                                                                                                                              major     The set index XOR-folds the tag into the low line-address bits, so every set and bank is reachable whatever bits the slice fixes.                                                                        every random test and the inclusion checker use the folded index, dv/tests/cases/slice_constant_bits
===  ====================================================================================================================================================================================================================================================================================================================================================================================================================  ========  =======================================================================================================================================================================================================  ===============================================================================================================

Far atomics
-----------

===  =========================================================================================================================================================================================================================================================================================================================================================  ========  ===============================================================================================================================================================================================================  ===========================================================================================================================================================================================
No.  Failing case                                                                                                                                                                                                                                                                                                                                               Severity  Fix                                                                                                                                                                                                              Test or run
===  =========================================================================================================================================================================================================================================================================================================================================================  ========  ===============================================================================================================================================================================================================  ===========================================================================================================================================================================================
14   The SnpInv answer of sharer 5 is held for 400 cycles. The atomic runs on the memory data, completes and passes the line on while sharer 5 still reads its old copy, so a flag written after the atomics is seen before them. In a variant an E owner turns M silently, and its dirty SnpRespData, arriving after the ALU has run, overwrites the result.   critical  An atomic executes only when its operand, both memory read beats and every snoop answer sent to the home are in.                                                                                                 dv/tests/cases/atomic_slow_sharer (slow sharer and a flag-then-data reader), dv/tests/cases/atomic_e_owner_writes, make model (gha_atomics) and make model-faults
15   Atomics A1, A2 and A3 wait on one line. A2 starts from the line A1 passed, finishes and is freed first, and its free wakes A3, which has already started, so A3 executes twice. A1 is freed later and wakes its stale link, by then a reused tracker of another line, which then has two heads.                                                            critical  A member that takes a passed line is marked started and is never woken. It closes only after its predecessor has been freed, so a run closes in chain order.                                                     dv/tests/cases/atomic_run_three (the head's CompData held back by data credits), the chain checker's order and once properties and their proofs with the passed-line start
16   A1 has a poisoned operand, writes the owner's dirty line to memory as its own write and also passes the line. A2 ends the run and writes its result under another AXI ID while A1's write is in flight, so memory may keep the older line. In a variant A1 closes with R beats still outstanding, and they land in the slot of the tracker's next holder.  major     A member that passes the line never writes memory. The passed line carries its poison and its origin, and the member that ends the run writes it. A head closes only after every beat of its memory read is in.  dv/tests/cases/atomic_poison_dirty_run (memory reordering across IDs), dv/tests/cases/atomic_pass_slow_r (owner data ahead of slow R beats), make model (gha_atomics) and make model-faults
17   The ReadShared of requester 4 makes it the owner (E), and its own AtomicLoad behind it is refused as a read from the owner, although the requester kept to its rules. The refused atomic ends before its WrData, which then lands in the tracker's next holder.                                                                                            major     An atomic from the recorded owner is served by the owner flow with X = R. An atomic that was sent DBIDResp never ends before its WrData has arrived.                                                             dv/tests/cases/atomic_from_owner, dv/tests/cases/atomic_after_upgrade, random runs with atomics from holders, make model (gha_atomics) and make model-faults
18   At the target of one atomic every 8 cycles, the serial loop of a run held the RAM read, align, add, insert, slot write, copy to the successor, close, free and wake, which is 10 cycles, and 13 to 15 with a wake op.                                                                                                                                      major     The successor starts at the pass. The inserted beat is written into its slot and forwarded from the insert register to its align stage, so the loop is only align, add and insert.                               dv/tests/cases/atomic_hot_counter, a figure test that reports the cycles per atomic and the memory reads and writes
19   A miss in the same set takes the line of the head atomic as a busy victim after the pass, and its recall is linked behind the head, in front of a successor that has already started.                                                                                                                                                                      major     A head passes its line only after its final entry write. A recall can then be linked only before the pass, and the head writes memory instead of passing the line.                                               dv/tests/cases/atomic_busy_victim (small build, every way busy)
===  =========================================================================================================================================================================================================================================================================================================================================================  ========  ===============================================================================================================================================================================================================  ===========================================================================================================================================================================================

Cache stashing
--------------

The RTL now serves the stash flows, and every test named in this table exists in ``dv/tests/cases``. Rows 20 to 29 each have a directed case, and several also have a case written from a counterexample of the protocol model. Rows 24, 25 and 27 are measured by ``make figures``. One of the named cases fails and is listed as a known issue on the verification page: ``stash_latency`` meets the stash snoop bound of row 25, into a full set too, but misses the CompData target that row 27 states for entries without a recall (up to 10 cycles against 4). ``stash_decline_full_set`` (row 22) passes; an earlier version read the entry two cycles before the stash's final write, which follows the recall's FILL, and now waits for that write. Each fix is in the cache stashing section of the interface specification.

===  ========================================================================================================================================================================================================================================================================================================================================================================================================  ========  =========================================================================================================================================================================================================  ======================================================================================================================================================================
No.  Failing case                                                                                                                                                                                                                                                                                                                                                                                              Severity  Fix                                                                                                                                                                                                        Test or run
===  ========================================================================================================================================================================================================================================================================================================================================================================================================  ========  =========================================================================================================================================================================================================  ======================================================================================================================================================================
20   Requester 3 writes line L with a WriteUniqueFull and a stash to T, L is cached nowhere, and an AtomicLoad of L waits behind the write. T pulls at once, and its CompAck arrives long before the write's B. A handoff on that CompAck starts the atomic, whose AR under another AXI ID returns the old line while the write is still in flight, and the atomic's own write later erases the written data.  critical  The final entry of a stash is written, and the line's next request served, only after T's answer, the last B and R beat, and the write of T's entry.                                                       dv/tests/cases/stash_slow_b (T answers at once, the B 300 cycles late with reordering across IDs, an AtomicLoad and a WriteUniqueFull behind), dv/tests/cases/stash_compack_before_b
21   X holds L in M. A WriteUniquePtl of bytes 0 to 7 of L carries a stash. X returns its dirty line and the memory read fails. Writing the requester's strobes alone leaves bytes 8 to 63 stale in memory while X no longer holds the line.                                                                                                                                                                   critical  When the read fails, the memory write carries the requester's bytes and every beat that X returned, with strobes on exactly those bytes. T's CompData is poisoned only on the beats that needed the read.  dv/tests/cases/stash_ptl_read_error (SLVERR on the read, memory and T's poison checked per beat)
22   A write stash into a full set waits for a victim recall to write T's entry. T declines at once, the B arrives and the transaction ends. A ReadShared of L then takes another way, the recall writes L into the reserved way, and the set holds L twice.                                                                                                                                                   critical  The final entry write also waits until T's entry has been written, whether T pulled or declined.                                                                                                           dv/tests/cases/stash_full_set_decline (every way busy, T declines at once, a ReadShared behind), dv/tests/cases/stash_decline_full_set (a known issue), dv/tests/cases/stash_pull_full_set
23   T's own WriteUniqueFull of L with data B waits behind another requester's WriteUniqueFull of L with data A and a stash to T. T holds no copy and pulls, gets A in E, and its core reads A after its own later store of B.                                                                                                                                                                                 critical  Requester rule 8 makes a target decline while it has any request of its own for the line outstanding, whatever the opcode.                                                                                 the cache model declines with any request of the line outstanding, dv/tests/cases/stash_target_own_request (T's own request of every opcode behind the stash), dv/tests/cases/stash_order_target
24   To reach 90% of a stream of one stash every 2 cycles, each pulled stash brings a SnpRespPull and a CompAck to the response port, and with full caches the victim's answer too. That is 1.35 flits a cycle on a port that takes one.                                                                                                                                                                       major     The response port is budgeted, and the stream target is one request every 4 cycles, with a cold snoop filter and with full caches.                                                                         dv/tests/cases/stash_stream (make figures), one stash every 4 cycles with a cold filter and with a full one
25   A stash to an uncached line in a full set queues its stash snoop and the victim recall's snoop in one decision. The recall's snoop takes the single snoop bypass, and the stash snoop leaves a cycle late, at S7.                                                                                                                                                                                         minor     The stash snoop takes the bypass ahead of a recall snoop from the same decision.                                                                                                                           dv/tests/cases/stash_latency (make figures), the 6-cycle figure, also into a full set
26   Forced broadcast is on and T's bit is clear. T's SnpInv and its stash snoop travel in one snoop job, one of them is lost, and the transaction waits forever for the other answer.                                                                                                                                                                                                                         major     When the write's own snoops reach T for any reason, the stash snoop is sent only after T's answer, and a snoop job never sends one target two snoops.                                                      dv/tests/cases/stash_force_bcast (forced broadcast on, T not present), dv/tests/cases/stash_broadcast, dv/tests/cases/stash_random_bcast
27   When T's entry needs a victim recall, the entry is written by the recall's last op some 6 cycles after T's answer, so the CompData misses its 4-cycle target in every full set.                                                                                                                                                                                                                           minor     The 4-cycle target is stated for entries that need no recall.                                                                                                                                              dv/tests/cases/stash_latency (make figures), the CompData figure with and without a recall, a known issue
28   The request opcode field widens to 5 bits with no stated need.                                                                                                                                                                                                                                                                                                                                            minor     The specification gives the reason. The stash takes the last two free codes, and the persistent-memory flush planned later needs codes of its own.                                                         dv/tests/cases/stash_illegal_opcodes (opcodes 0x10 to 0x1F on the 5-bit field), and make lint and make elab on both builds
29   A write stash's CompData leaves before the B, and the B returns SLVERR. T holds the new line in E, memory never took it, and once T has evicted the clean line, readers see the old value.                                                                                                                                                                                                                minor     The error is logged and reported in the writer's Comp, and memory's copy of the line is undefined afterwards, as after any failed write.                                                                   dv/tests/cases/stash_write_error (SLVERR on the write, the writer's err, the error log and T's line)
===  ========================================================================================================================================================================================================================================================================================================================================================================================================  ========  =========================================================================================================================================================================================================  ======================================================================================================================================================================

Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least easily: same-line order, that nothing is lost or duplicated, that credits and stages are never shared, that a chain has one head, that the merge of a partial write keeps the right bytes, that an atomic's new line lands in the right slot, and that a ready request or tracker moves on within a bound. Each proof wraps one unit at a small size in a harness under ``formal/``, with its own model of what the unit should do, written from the interface specification. The unit's inputs are free apart from the assumptions listed below. Every proof in ``make formal`` is unbounded. The FIFO and filter proofs use PDR on the bit-level model. The ingress, data buffer and tracker chain proofs use k-induction (``smtbmc yices``, or ``smtbmc bitwuzla`` for the data buffer's execute proof), and the depth in the table is the induction depth, not a bound on the traces covered.

``make formal`` runs every proof as a make job of its own, ``FORMAL_JOBS`` at a time, prints one line a proof and closes with the count of passed and failed proofs. It fails on any failed, undecided or timed-out proof. Every proof has a limit of 600 s.

The same properties run in simulation as concurrent assertions in bound checkers (``gha_fifo_checker``, ``gha_ingress_checker``, ``gha_ingress_offer_checker``, ``gha_sf_stage_checker``, ``gha_dbuf_merge_checker`` and ``gha_trk_chain_checker``), next to the units' own checkers. The link invariants of the k-induction proofs (see below) are proof aids and have no simulation twin. The data buffer's execute checks and the place of a recall made during a run have no simulation twin yet (see below). The handoff budget, whose proof is still undecided (see below), is checked in simulation by ``gha_handoff_checker`` (see the verification page).

Proofs
------

====================  ========================================  =================  ============  ==========
Proof                 Property                                  Sizes              Engine        Time
====================  ========================================  =================  ============  ==========
gha_fifo              every entry leaves exactly once, in       DEPTH 3 and 4,     abc pdr       7 s, 28 s
                      order, with its data, and the level is    WIDTH 4
                      right
gha_ingress (order)   an issued request is the oldest of its    N_REQ 2,           k-induction,  153 s
                      requester and no older request of its     SF_SETS 16,        depth 2
                      line is still buffered                    4 lines
gha_ingress (credit)  credits held plus requests buffered       as above           k-induction,  74 s
                      never exceed 4 a requester, and exactly                      depth 2
                      the requests sent with a credit are
                      accepted
gha_ingress (offer)   a head whose older same-line requests     N_REQ 2,           k-induction,  65 s
                      have issued is offered in the same cycle  SF_SETS 16,        depth 2
                      once its bank, set and tracker checks     2 lines
                      pass
gha_ingress           no credit takes a requester above its     as for order       k-induction,  68 s
(throttle)            limit, and a requester below its limit                       depth 2
                      gets a credit in the same cycle or the
                      next
gha_sf                no two ops of one set between S2 and S6,  N_REQ 2, N_TRK 8,  abc pdr       11 s
                      no bank read and written in one cycle,    SF_WAYS 2,
                      no issue before the reset sweep, one      SF_SETS 16
                      grant a cycle, a walk op that has waited
                      three cycles takes the first slot its
                      bank and set allow
gha_dbuf (beat0,      a read of a merged beat gives the         N_TRK 2,           k-induction,  12 s, 20 s
beat1)                requester's bytes under its strobe and    2 byte lanes       depth 2
                      the owner's elsewhere, with the full
                      strobe, and a beat with WrData alone
                      gives the requester's strobe and bytes,
                      while atomics run in the other slot
gha_dbuf (exec)       an executed beat is the ALU reference     N_TRK 2,           k-induction,  352 s
                      result on its slot's line and operand     2 byte lanes,      depth 6,
                      and is written four cycles after the      fields of 1 and    bitwuzla
                      accept, with the old value, a passed      2 bytes
                      line lands whole in the successor's
                      slot, and the memory write and the
                      CompData read the new line and the old
                      value
gha_dbuf_alu (add,    the new beat and the old value match the  256-bit beat,      k-induction,  11 to
logic, minmax, swap,  reference three cycles after the input,   every size and     depth 5       102 s
compare)              for every operation of the task, every    offset
                      size and offset and an old beat taken
                      from the slot or forwarded from the last
                      result, which holds until the next one
gha_trk_chain         members of a line, recalls and passed     N_TRK 4,           k-induction,  81 s
(order)               lines included, start in arrival order,   2 lines            depth 3
                      a line has at most one live head, a
                      request appended as a recall links
                      behind the same member becomes the
                      recall's successor, and a member that
                      takes a passed line closes after the
                      member that passed it
gha_trk_chain (once)  every member starts exactly once (never   as above           k-induction,  75 s
                      both passed and woken or handed off), is                     depth 3
                      freed only after it started, and while
                      it waits has an older member of its line
                      that has not handed off
gha_trk_chain         a ready tracker is picked to close        N_TRK 4, 2 lines,  k-induction,  98 s
(progress)            within 4 cycles                           no recalls         depth 5
gha_trk_chain         a recall linked while a member of its     N_TRK 4,           k-induction,  89 s
(place)               line is picked for execution or holds a   2 lines            depth 3
                      passed line, and is not picked to close,
                      goes behind the line's youngest member
gha_trk_close (n32,   a ready tracker is picked to close        N_TRK 32 and 128,  k-induction,  7 s, 212 s
n128)                 within N_TRK cycles in which no recall    with recalls       depth 2
                      wake is held
gha_trk_close         from the third cycle of a stop of the     N_TRK 32 and 128,  k-induction,  4 s, 17 s
(hold32, hold128)     close pick by held recall wakes, one of   with recalls       depth 3
                      them is pushed in every cycle
====================  ========================================  =================  ============  ==========

The times are those of one ``make formal`` run with ``FORMAL_JOBS=2`` on 8 cores shared with other work, at a one-minute load average between 30 and 47. The whole run took 11 min 47 s (985 s of CPU time by the proof tool's count). The slowest proof, the close bound at 128 trackers, used 269 s of its 600 s limit, and an earlier run of the chain once proof at a load average of 46 used 374 s. After the tracker's timing restructure was merged, ``make formal`` ran again with ``FORMAL_JOBS=2``, at a load average between 23 and 49, and all 14 proofs passed in 23 min 35 s. The slowest were the chain once proof (452 s), the chain order proof (422 s), the ingress order proof (401 s) and the close bound at 128 trackers (333 s), so on a machine this heavily loaded the chain proofs come within 150 s of their limit. The chain and close rows of the table were measured again after recalls were added to the close harness and appends beside recall links to the chain harness, each proof started alone with ``make formal-<proof>`` and at most three running at a time, at a one-minute load average between 56 and 78. The close bound at 128 trackers then used 593 s of its 600 s limit, so on a machine loaded like this it can time out, and a second run at a load average between 39 and 63 took 249 s. With the pass in the chain harness, the three chain rows were measured again in the same way, at most two proofs at a time, at a one-minute load average between 9 and 40. Earlier runs of the same harness logic at a load average between 35 and 71 took 499 s (order), 448 s (once) and 544 s (progress), so under such a load the progress proof can time out as well. After recalls during a run were allowed in the chain harness and atomics in the data buffer harness, the three chain rows and the data buffer rows were measured again in the same way, at a one-minute load average between 23 and 30. The once proof then used 574 s, the progress proof 564 s and the data buffer's execute proof 513 s of their 600 s limit, so each of them can time out on a machine loaded like this. The progress proof runs without recalls, so its harness logic did not change. The chain proofs ran again on the final chain RTL, whose last change was to a comment, at a load average between 19 and 26 (order 310 s, once 246 s, progress 463 s). The close proofs read the same unit and ran again then too, in 15 s at 32 trackers and 515 s at 128. The chain rows of the table were measured once more after the last change to the place check of the harness, which leaves the other tasks as they were, at a load average between 14 and 16 (order 216 s, once 314 s, progress 348 s). After the place task gained its own invariant (see Findings), the four chain rows were measured again with ``make formal-gha_trk_chain.<task>``, at most two proofs at a time, at a one-minute load average between 9 and 20 (order 100 s, once 91 s, progress 113 s, place 89 s). A second run of the place proof at a load average between 20 and 30 took 226 s. A whole ``make formal`` with ``FORMAL_JOBS=1`` then passed all 21 proofs in 24 min 12 s at a load average between 12 and 30, with the place proof at 142 s, the chain once proof at 189 s and the close bound at 128 trackers at 312 s. After the ALU's 64-bit add was rebuilt as a carry tree, the five ALU proofs and the data buffer proofs ran again in the same way, at a load average between 21 and 25: add 48 s, logic 14 s, minmax 102 s, swap 11 s and compare 34 s, and the ALU cover task reached its covers in 4 s. The data buffer's merge proofs took 12 s and 20 s and its execute proof 352 s. A bounded check of the execute harness from reset reached step 9 after 4 minutes with yices and after 44 s with bitwuzla, which is why the execute proof runs on bitwuzla. A run with boolector in place of yices did not finish within the limit, PDR did not finish within 300 s at 32 trackers, and at an induction depth of 1 the link invariants are not inductive. After the timing parameters of the Findings were added to the close harness (left out at their zero defaults, so the proofs read the same model), the 32-tracker proof passed in 31 s and the 128-tracker proof in 326 s, run alone at a one-minute load average near 15. At a load average of 20 to 26 the 128-tracker proof ran out of its limit, with this harness and with the one before the change alike. The close pick is now one prefix over the ready entries, registered one-hot (see the microarchitecture page). It picks the same entry in the same cycle as before, so no property of the chain or close harness changed its timing. Both harnesses gained an invariant that holds the close and free registers one-hot to the close index and the free index, and they read the index that the unit encodes from the close register. The chain and close rows were measured again on that RTL, each proof started with ``make formal-<proof>`` and at most two at a time, at a one-minute load average between 15 and 33. The first runs of the order and progress proofs timed out at 600 s at a load average near 30, and their reruns passed in 185 s and 578 s. The 128-tracker close proof timed out twice while its one-hot invariant compared the whole close register with a shifted bit, and it passed in 385 s once the invariant was written per tracker. The once proof took 364 s. The progress proof then came within 22 s of its limit, so on a loaded machine it can time out. The chain and close rows of the table were measured last, on the final harnesses, at a load average between 1 and 8, where the three chain proofs took 81 s (order), 75 s (once) and 98 s (progress). The depth of a k-induction proof is the number of cycles over which the induction step assumes the properties, and the base case checks every trace of that length from reset.

The cover tasks show that the harnesses are not vacuous. ``make formal-gha_dbuf.reach`` reaches a read of a beat with WrData alone in 10 cycles and a read of a merged beat in 12 (owner's byte) and 13 (requester's byte). With atomics in the other slot it also reaches a beat of the watched slot sent round the merge queue by an execute write to its bank in 5 cycles, and a merge write of the watched beat held back by an execute write in 8 (9 s for all five). ``make formal-gha_dbuf.exec_reach`` reaches an execute write, a pass write and a member three cycles behind its predecessor that takes the line from the insert stage in 14 cycles, a CompData read of an old value in 17 and a memory write read of a line that was passed in and executed in 20 (115 s). ``make formal-gha_trk_chain.reach`` reaches a recall woken at once in 7 cycles, an S3 append in 9, and a start by handoff and a start by the free of a predecessor in 10. Its covers of a recall linked ahead of a waiting member, a recall started by handoff or by a free, three members of one line and the stale predecessor cases lie at 11 cycles or more, and they were not reached in 20 minutes at a load average above 40. ``make formal-gha_trk_chain.link`` reaches a request appended behind the same member that a recall links behind, in the same cycle, in 11 cycles (20 s). ``make formal-gha_trk_chain.run`` reaches a run of three, in which the member that took the first pass passes the line on, in 13 cycles (33 s), and ``make formal-gha_trk_chain.pass_append`` reaches a pass in the cycle in which a new request is appended behind the member that takes the line, in 12 cycles (19 s). Both run without recalls. ``make formal-gha_trk_chain.run_recall`` reaches a recall linked behind a run's tail and one linked behind a lone picked atomic in 8 cycles, and one linked behind a tail that holds a passed line in 13 (110 s on the final RTL). Its fourth cover, a recall linked ahead of a member of a run, which is the failure of the place task, is reached in 16 cycles (430 s). In that trace atomic A0 in tracker 3 is picked in cycle 8, A1 (tracker 0) and A2 (tracker 1) are appended behind it in cycles 8 and 11, A0 passes its line to A1 in cycle 12 and is freed in cycle 14, and in cycle 15 a recall in tracker 3 links behind A1, which has not been picked, ahead of A2. An earlier form of the check also counted a member that was picked to close as part of the run, and its cover was then reached by a recall linked behind another recall whose predecessor, a lone atomic, was closing, which is no failure of the rule. ``make formal-gha_trk_close.reach`` reaches a held recall wake at 32 trackers in 6 cycles, and in the same cycle a ready tracker whose close is stopped by it (10 s). ``make formal-gha_trk_close.reach_hold`` reaches a stop in its third cycle at 8 trackers with four lines in 8 cycles (2 s). None of the cover tasks is part of ``make formal``.

How the models work
-------------------

The FIFO proof follows one token, a data value that is pushed at most once. The harness counts the entries ahead of it, and the token must appear on the output at exactly the pop that empties that count and at no other pop. This covers loss, duplication and reordering at once.

The ingress model keeps one queue a requester, an arrival-order bit for every pair of entries and the credits each requester holds, counted from ``s_req_crd_rtn`` and the accepted requests. A credit pulse can be used by a request in the same cycle. A requester whose DomainExit has been accepted is refused until its next domain entry (``credit_grant``), as the interface specification requires. The buffer releases a same-line successor one cycle after its predecessor issues, and the model allows that cycle, including for a request that arrives in the issue cycle.

Since the request port got its P0 register, PDR no longer closes the ingress proofs within their limit, so they are proved by k-induction with a set of link invariants (``a_link``) that hold the unit's state to the model in every task. A request in the model sits in exactly one of P0 and its buffer, and P0 holds the newest request of its requester. The read and write pointers, the counts and the credits out match the model's queues and credits. Every buffered request and the P0 request carry the model's fields. A buffered request depends exactly on the older buffered requests of its line, and for one cycle more on one that has just issued. The model's arrival order is a strict total order of the requests it holds. With these the induction closes at depth 2. The link invariants are checked like any other assertion, so a wrong one fails the proof rather than weakening it.

The throttle proof uses the same model. A requester's limit is LIMIT while WI_THROTTLE names it with EN set and LIMIT below 4, and 4 otherwise. It counts the credits the requester holds plus its buffered requests, P0 included, as the interface specification does. A credit pulse must leave that count at or below the limit of its own cycle. A requester is owed a credit in a cycle when it is in the domain (granted and without an accepted DomainExit), online, the reset sweep is done, it gets no grant and sends no accepted DomainExit in that cycle, its count is below its limit and it gets no pulse. It must never be owed a credit in two cycles running. Withheld credits therefore start to return in the cycle after LIMIT rises or the throttle ends, and k of them are back within 2k cycles. A lowered limit takes effect as the requester spends its credits, because a credit already returned is never taken back. The only extra link invariant is that the model's domain membership matches the unit's.

The data buffer proof watches one byte lane of one beat of one slot, which serves a single WriteUniquePtl for the whole run. The harness copies the first WrData and the first SnpRespData of that beat at the port. A read on client B once both done reports have come must give the requester's byte where its strobe is set and the owner's byte elsewhere, with the strobe bit set. A read after the WrData alone, with no owner beat sent, must give the requester's strobe bit and, where it is set, its byte. The beat0 task watches lane 0 of beat 0 and the beat1 task lane 1 of beat 1. The other slot, the read clients, the AXI R beats of the other slot and every other byte are free.

The proof reads the unit with two byte lanes (``formal/gha_dbuf_lanes.sv`` redefines the data and strobe widths for the harness alone), and this covers the full 32 lanes. In ``gha_dbuf`` the data and strobes of one lane only meet those of the same lane: in the registers and the banks, in the byte overlay of the merge, in the stored mask and in the strobe returned to client B. The one place where lanes meet is the test of whether a stored WrData mask has any bit set, which decides whether a SnpRespData beat is merged or written directly. Any run of the full-width unit therefore maps onto a run of the two-lane unit with the same control, with the watched lane kept and the other lane's strobe set whenever any other lane's strobe is. Every lane is built by the same loop, so one lane stands for each of them. The merge queue keeps its full depth of 8 and the data credits their number.

Earlier this proof ran PDR at the full width and was still undecided at 600 s. It now closes by k-induction at depth 2 in a few seconds with link invariants (``a_link``). The data credits the sender holds, the returns owed, the decode register and the merge queue add up to 8 once the sweep has granted them. The queue's pointers match its count, and a merge in progress holds the head's fields. Each message of the watched beat is, from the cycle after the port, in exactly one of the decode register, the direct write stage, the merge queue and the bank, and each copy carries the model's byte and strobe. The bank holds the requester's byte once its WrData is written (where the strobe is set), the owner's byte once the SnpRespData is written, and the merged byte once both are. A merge of the watched beat finds the other message already written, reads the stored row and holds the merged byte until its write, and a done report of the watched slot comes only after its message is written.

Atomics run in the merge proofs as well. The other slot may be allocated as an atomic, and execute commands, passes included, are free apart from never naming the watched slot, which serves a WriteUniquePtl. An execute write takes its bank in the cycle after the decode of a mesh beat, so a beat of the watched slot whose bank is written then goes round the merge queue instead of the direct stage, and it can reach the queue before the other message is written. The queue invariants therefore no longer require the other message to be written. They say instead that an owner beat queued before the WrData was decoded keeps every byte and that the WrData then waits behind it, and that a merge holds the stored byte or the message's byte, as its strobe says. A WrData beat without strobes stays in the direct stage and loses its bank to the execute write. It brings no byte, so nothing is lost, and an invariant says that an execute write meets a direct beat of the watched slot only then.

The stash tasks run the merge harness with the watched WriteUniquePtl carrying a stash (``alloc_stash``), so it reads memory and its R beats meet the WrData and the owner's data in the slot. No other slot serves a stash. Once the WrData, both R beats and any owner data are in, a read of the watched beat on client B, which feeds the memory write, must give the requester's byte where its strobe is set, else the owner's, else memory's, with the strobe set. After a failed read the strobe must be set only where the requester or the owner wrote the byte, and the byte is then checked only there (``a_stash_memory_write``). A read on client A, which feeds T's CompData, must give the same byte wherever it is written (``a_stash_comp_data``). The stash0 task watches lane 0 of beat 0 and stash1 lane 1 of beat 1, each by k-induction at depth 2 with yices. Their link invariants hold the held R beat to the model. Only the watched slot is marked as a stash slot, a held R beat belongs to it and was taken after a message of its beat, it carries memory's byte, a merge from R works on the held beat, and the slot's failure flag is set exactly when a failed R beat was taken or waits on the port. Without a stash no R beat is ever held. The stash_reach task covers a held R beat under merge, memory's byte merged beside the WrData, a failed read, and the owner's byte over a failed read (cover mode, depth 24). The merge checker carries the same stash checks into simulation.

The three stash tasks are in ``formal/gha_dbuf.sby``. When the stash merge was added to the data buffer, stash0 and stash1 passed and stash_reach reached its covers. They are in none of the lists of ``formal/formal.mk`` yet, so neither ``make formal`` nor a ``make formal-<task>`` target runs them, the table above has no row for them, and no run time of theirs is recorded here.

The execute proof (``make formal-gha_dbuf.exec``) follows every slot in a model built at the ports. A slot is allocated once, as an atomic or not, and never cleared, so with two slots a run has two members. The model takes an atomic's operand from its first WrData and its line from the memory beats and, where owner data is expected, from the first SnpRespData of each beat, which stays over a memory beat in either order. The execute command comes when the tracker would send it: the operand's done report has come, and the line is in, either as both memory beats and the owner's done report when owner data is expected, or as a line passed from the member ahead. A pass goes to an atomic that has not executed, has no memory beat and expects no owner data. At the accept the model applies the ALU reference (the include shared with the ALU proof and its checker) to the target beat of the line and the operand, and for a pass it moves the line on to the successor. Four cycles later the bank write must carry the new beat into the executing slot, or both beats into the successor's slot for a pass, and the operand entry must receive the old value of the field. A read on client B of an atomic's slot after its done report must give the new line with every strobe set, unless the line was passed on, and a read on client A must give the old value. For example, atomic A0 in slot 0 adds 5 to byte 1 of beat 0, whose memory beat was 0x2A00, and passes the line to A1 in slot 1. Four cycles after the accept, bank 0 of slot 1 is written with 0x2F00 and bank 1 of slot 1 with slot 0's beat 1, and slot 0's operand entry with 0x2A00.

Fields in this proof are one or two bytes and start in the two byte lanes. A wider field would carry into lanes that the two-lane buffer does not have, while the ALU's own 256-bit beat, forwarded from one member to the next, keeps them, so the model and the unit would part only because of the reduction. The ALU is proved on its own at full width by ``gha_dbuf_alu``. Nothing is poisoned, so the poison and failure flags of a line are not checked here. The induction closes at depth 6 with link invariants (``a_exec_link``) in the manner of the merge proof. The execute stages carry the model's commands. The operand is in exactly one of the decode register, the merge queue and the operand entry, and each owner beat in one of the decode register, the direct stage, the merge queue and the bank, each copy with the model's data. The bank holds the model's line once the last write of a beat has landed, the operand entry holds the old value once the execute has written it, and a slot not yet allocated holds no flag and no message. The ALU's stages have no invariant of their own, and at depth 6 the induction step fills them within its window.

The tracker chain harness drives ``gha_trk_chain`` through its own model of the rest of the tracker and of the pipeline. Ops go from an S1 pick (a new request, a granted wake, a granted handoff or finalize op, or a walk op) through S2 to S6, one op a cycle, and the pick keeps to the set interlock, so no op is picked while a non-bubble op of its set is in S2 to S5. A request that S3 appends is a bubble from S4. A new request allocates a free tracker at S2. A new head, a woken member and the successor of a handoff are decided at S5 of their op, and the decision sets any mix of the CompAck, snoop and finalize waits. CompAck and the last snoop answer arrive at any time, and the handoff or finalize op clears its waits at S5. A tracker may be ready only when it is decided and waits for nothing, and a ready tracker stays ready until it closes. Beside this the harness keeps the chains as the specification describes them. It records the members of each line in the order in which they passed S3, which of them have started (as a new head at S3, by the free of their predecessor, by a handoff grant or by a passed line) and which have handed off.

Recalls are allocated at S5 of a deciding op or a walk op, in a free tracker, for the other line of the set. A recall from a miss is linked or not at will, while a walk recall is always linked. An unlinked recall is decided at once and is only made when no tracker holds its line, because its victim way is then not busy. The model places a recall that is linked behind a live member right after that member in the arrival order, so it is younger than the member and older than every request that waits behind it. A recall that finds no live member starts at once, as the youngest member of its line. From then on a recall is a member like any other, and the order, once and lost checks apply to it. For a recall the set matters, so the harness has a free input, held from reset, that puts both lines in one set. With it, ops of both lines keep to one interlock, and recalls and walk ops are allowed. Without it, each line is its own set and no recall is made.

The harness lets a new request pass a non-bubble op of the other line in S3, which the set interlock of the design does not allow. The request then reaches S3 as that op reaches S5, so an S3 append and a recall link can land on the same member in one cycle. If the op makes a recall in that cycle, the request must append and the recall must link, because a new head or a recall that starts at once beside it would be two starts of a line in one cycle, which the interlock keeps out. The unit saves the appended request as the recall's successor, and the model places the recall ahead of the request in the arrival order. For example, with member M at the tail of line A, a miss of line B at S5 links a recall of A behind M while a request of A appends behind M at S3. The chain afterwards runs M, the recall, then the request. The order task also checks that the recall's completed link in the next cycle names the request as its successor (``a_append_link_next``).

Far atomics add a third way for a waiting member to start, the passed line. Every new request gets a free atomic flag at S2, and a recall is never an atomic. An atomic is decided without a CompAck wait, as no CompAck is expected for it. The harness marks a decided atomic whose finalize wait is clear as picked for execution, at any time and several at once if it likes, and the mark drives ``exec_started`` until the tracker is freed. A pass may then come from a picked member that has not passed before and is not closing, to the member that its successor link names in that cycle, when that member is an atomic that has not been picked. The unit's own successor lookup and command register put at least two cycles between an append and a pass to the appended member, but the harness does not wait for them, so a pass may come in the cycle after the append. The model starts and decides the member that takes the line, with no op, counts the head as handed off, and keeps the member open behind the head until the head's close. Nothing in these rules says that the member that takes the line is waiting, or that it is the oldest waiting member of its line. Both are checked at the pass, by the start checks of the once and order tasks. The order task also checks that the member is picked to close only after its head (``a_pass_close_order``).

The head writes its final entry before it is picked, and that write removes the line from the snoop filter, so no victim recall of the line is made until the run has ended. One recall can still come. The exit walk rebuilds a line from a wildcard way and recalls it while a run of that line executes, and the chain links that recall behind the first live member or, when the run leaves none, behind the line's tail (see the microarchitecture page). The harness makes recalls of a line at any time, during a run too, and the order, once and lost checks apply to them as to any other. A recall that is linked behind the head before its pick is allowed. It then becomes the head's successor, and since a recall is no atomic, no pass follows. For example, atomics A0, A1 and A2 of one line wait in that order, with a ReadShared R behind them. A0 passes its line to A1 and A1 to A2. A0's free wakes nobody, A1 closes after A0 and A2 after A1, and A2's free wakes R. Had a recall been linked behind A0 before its pick, A0 would have passed nothing, and its free would have woken the recall. A recall made after A0's pick links behind R, the tail, and is woken by R's free.

Stashes add a source of FINAL ops that is no answer. A decision may mark its tracker as a stash (``decide_stash``), which then waits for a FINAL of its own, expects no CompAck and is no atomic. The harness raises the stash's FINAL on the unit's stash port (``stash_raise`` and ``stash_raise_trk``) at any time while the tracker is a decided stash that waits for its FINAL, has no snoop answer pending and has raised nothing yet. The unit enters the raise at once when no answer is on the response port. Otherwise it keeps the raise in its hold register for one cycle and enters it in the next cycle, whatever the port carries then, as the queue's lead push or into an empty head register ahead of the answer's op. ``a_stash_hold_bound`` requires that the hold register never holds a raise for two cycles in a row, and the place count of the link invariant makes sure that the raise is not lost on the way. The model sets the tracker's op wait when the hold register takes the raise, and the link invariant that counts a waiting tracker's places in the op queue, its head register and S2 to S5 counts the hold register as one more. Two more assertions cover the stash in the order, once, progress and place tasks. ``a_stash`` requires that a stash tracker is busy, expects no CompAck and is no atomic, and that the hold register holds only a stash that waits for its FINAL with its op wait set. ``a_stash_no_handoff`` requires that no HANDOFF op is granted for a stash. The reach task has covers for a stash FINAL granted (``c_stash_final``) and a held FINAL pushed while the head register is full (``c_stash_final_queued``). It also has covers for a held raise going in beside an answer's raise behind a queued op (``c_stash_spill_queued``) and into an empty head (``c_stash_spill_head``). The close harness ties the stash port off. With this source in the harness, the order, once, progress and place tasks (``make formal-gha_trk_chain.<task>``) and the close tasks n32 and hold32 passed. Those runs are not the ones timed in the table above. A run of the reach task on the current RTL (``make formal-gha_trk_chain.reach``, outside ``make formal``) stopped at its limit of 1,800 s while it searched step 17 of its depth of 24. It had reached 14 of its 15 covers, ``c_stash_final``, ``c_stash_final_queued`` and ``c_stash_spill_head`` among them (all three at step 8), and not ``c_stash_spill_queued``, so no proof trace shows a held raise going in beside an answer's raise behind a queued op.

The place task (``make formal-gha_trk_chain.place``) checks the rule of the interface specification (section Runs of atomics) that a recall made after the first member has given up the line's entry goes behind the line's last request. While a member of the recall's line that was picked for execution or holds a passed line has not been picked to close, the recall must be linked behind the youngest member of the line (``a_run_recall_tail``). A member that is closing has ended its part of the run, and the member behind it is then the line's live head. It runs with the invariants of the order and once tasks and one of its own: an atomic hands off only by passing its line. An atomic is decided without a CompAck wait, and the unit makes a handoff op only for a tracker that expects a CompAck, so an atomic's handoff or finalize op is always a finalize. The invariant is checked in the place task alone, so the order, once and progress tasks are as they were. With it the place task closes at depth 3 and is part of ``make formal`` (see Findings for the state that it rules out).

The chain proofs use the same approach as ingress, with link invariants on the unit's successor and predecessor links, tail flags, close and free registers, the recall link registers and both index queues, and close at depth 3. A member's predecessor link is set exactly while a member of its line that has not closed points to it and has either not handed off or passed its line to it. In the cycle after a recall link, the recall's own links are still being copied from the saved successor of the member it follows, and the invariants take them as already done. The progress proof runs without recalls, but with passes, so it holds the predecessor links to the model as well. It also keeps the last four close picks and holds them to the waiting trackers, because a tracker picked to close cannot be ready again within four cycles. The close pick is round robin, so the proof also holds the pick's mask to a pointer and bounds the wait of every ready tracker by its distance from that pointer, which falls by at least one in every cycle that it waits. It closes at depth 5.

Four more invariants hold the pass. The unit's pass flag of every entry matches the model, and the unit's ``pass_wait`` is set exactly while the member that took a line waits for its head's close, when it cannot be closing itself. An atomic never waits for a CompAck and has no handoff or finalize op pending without its finalize wait, and a picked member is a decided atomic without a finalize wait. A head that has passed its line and is not closing points to the member that took it, which is an open member of its line and younger than the head.

The close pick harness proves the same bound at the builds' 32 and 128 trackers. The close pick and the closing flags of ``gha_trk_chain`` depend on ``ready``, reset and the recall wakes that are held back from the wake queue. A recall wake that meets the wake of a free is held a cycle as a bit of its tracker, and while any is held no tracker is picked to close. The harness therefore makes recalls, which are its only members. A recall takes a tracker that holds nothing and is neither ready nor closing, for one of two lines, and keeps it until it is freed. It is linked or not at will, and an unlinked one is made only when no tracker holds its line. A recall linked behind a recall of its line is woken by that recall's free, and a recall that finds no live member wants its wake pushed at once, so the two can meet. A linked recall starts when its wake is pushed, and a recall may be ready only once it has started. Any other tracker stands for a request, which the harness does not model, and may be ready at will as before. Requests, handoffs and wake grants are tied off at the unit. For example, recall R1 is linked behind R0, R0 closes, and its free wakes R1 in the cycle in which recall R2 of the other line, which found no live member, wants its wake pushed. R2's wake is held for a cycle, and in that cycle no tracker is picked to close.

A held wake does not move the pick's pointer, so the harness counts only the cycles in which no recall wake is held, and the bound is on that count. The induction closes at depth 2 with three link invariants: the pick's mask holds the entries from a pointer up, a tracker is closing for exactly the two cycles from its pick to its free (the close and free registers hold it one-hot, and the index is the one they encode), and the counted wait of every ready tracker plus its distance from the pointer is at most N_TRK - 1. Other assumptions are as before: a closing tracker is not ready, and a ready tracker stays ready until it closes. The harness keeps the wait counts in one flat vector rather than an array, because with an array the solver had not finished after 300 s at 16 trackers, where the flat vector takes seconds. The plain bound of N_TRK cycles, with the held cycles counted, does not hold in this harness (see Findings).

The hold tasks bound the stopped cycles themselves. A stop is a run of cycles in which some recall wake is held, and the property is that from the third cycle of a stop on a held wake is pushed in every cycle (``a_hold_push``). A free wake can only come from a pick two cycles earlier, and no tracker is picked during a stop, so only the picks of the two cycles before the stop can still take the push port. The harness counts the cycles of the present stop up to two, and the induction closes at depth 3 without link invariants. A stop therefore lasts at most two cycles more than the number of wakes it pushes, and since each stop ends with a push, the stopped cycles in any wait of a ready tracker are at most three times the held wakes pushed in that wait. With the counted bound this gives the close bound in cycles of the interface specification (section Latency).

The snoop filter proof reads the stage occupancy from the ports. S3 is S2 a cycle later and S6 is S5 a cycle later, and every op at S5 is taken to write its row at S6, which is stricter than the design needs.

Assumptions
-----------

* Reset is asserted in the first cycle.
* FIFO: no push while full. A pop of an empty FIFO is allowed and ignored.
* Ingress: line addresses stay below 4 (below 2 for the offer proof), so a line's set is the line itself. Transaction ids use one bit, opcodes are limited to ReadShared, ReadUnique, CleanInvalid and DomainExit, and QOS_AGE stays below 8. ``new_grant`` comes only with ``new_valid``. The throttle inputs are free in every cycle.
* Snoop filter: none beyond reset. The op sources (the exit walk included), the tracker's chain flag and the decision's write command are free.
* Tracker chains: the pipeline and tracker model above. Lines take one bit. DomainExit requests are not modelled, and ``hf_grant`` and ``wake_grant`` come only with their valid. A new request may pass an op of the other line in S3, and then appends if that op makes a recall, which links. A tracker may be ready only while ``pass_wait`` is clear, as in the tracker.
* Atomics in the chain harness: the atomic flag of a new request is free, an atomic's decision sets no CompAck wait, and the execute pick and the pass keep to the rules above (a pass from a picked member that has not passed and is not closing, to its current successor, an atomic that has not been picked). A recall of a line may come while one of its trackers is picked or holds a passed line.
* Close pick: the recall and tracker model above. Lines take one bit, every tracker has set 0, and no request, handoff or wake grant is made. The timed and scheduled tasks add the recall timing, the line gap, the reuse delay and the recall pool of the table under Findings, and the scheduled tasks give lines three bits.
* Data buffer merge: senders use only the data credits that the buffer returned, and ``sweep_done`` stays set once set. The watched slot is allocated once as a WriteUniquePtl, takes no data before that, expects both WrData and SnpRespData, is never cleared and receives no AXI R beat. No allocation is both an atomic and a WriteUniquePtl, and no execute command or pass names the watched slot.
* Data buffer stash: as for the merge, except that the watched WriteUniquePtl carries a stash and reads memory. Each of its R beats comes once, and a beat that waits with ``RREADY`` low stays on the port unchanged. No other slot serves a stash.
* Stashes in the chain harness: a stash's decision sets the finalize wait and no CompAck wait, and is never an atomic's. Its FINAL is raised only while the stash is decided, waits for its FINAL, has no snoop answer pending and has no op queued or in flight.
* Data buffer execute: as for the merge for credits and the sweep. Every slot is allocated once and never cleared and takes data only after its allocation. An atomic's slot expects WrData and keeps its SnpRespData expectation, and it takes one memory beat a beat at most, before it executes or takes a pass. The execute command and the pass keep to the rules above, and the command is well formed with a field of one or two bytes in the first two byte lanes. Nothing is poisoned.

Findings
--------

The S5 entry of the set interlock is redundant. The bank slot already keeps any op of the S5 op's bank, and so of its set, from issuing, and the set proof still passes with S5 taken out of the interlock. The bank rule lets two ops of one bank issue in consecutive cycles, because each uses the port once for its read and once for its write. "At most one op every two cycles" in the microarchitecture note therefore holds as an average, and the proof checks the port itself.

The recall link left a stale predecessor link in two cases, both found by the induction step of the order proof with recalls. The restructure of ``gha_trk_chain`` for timing, which drops a predecessor link in the cycle after its close pick, removed the second case, and the order and once proofs now pass with it allowed. The first case was a fault of the unit and is fixed: a handoff to the recall in the link cycle now clears the flag that the link completion sets (``!link_pred_closing && !prev_handoff``), and the order and once proofs pass with the case allowed.

* The member M that recall R is linked behind hands off in the cycle that completes the link. The handoff goes to R, because M already points to it, and the handoff clears R's predecessor flag. In the same cycle the link completion sets the flag again (``prev_valid_reg <= !link_pred_closing``), and the later assignment wins. R then runs as the head of its line but does not show as first live until M closes. The handoff can issue in that cycle because the miss that made the recall has just left S5, so the set interlock no longer holds it back.
* M is picked to close in the cycle of the link. The close pick clears the predecessor flag of M's old successor W, and in the next cycle the relink to R only moves a flag that is still set, so W keeps no predecessor. W then shows as first live while it waits behind R.

In both cases the first-live flags of the line are wrong until M closes or is freed. A second recall of the same line in that window (a walk recall for a DomainExit, which is linked through the same logic) finds no live member and starts at once beside R, or finds two first-live members and links behind both. A directed run of ``gha_trk_chain`` alone with 4 trackers (written for this check and not kept) showed both. In the first case R was linked behind M in cycle 5, M handed off to R in cycle 6, and from cycle 7 R kept its predecessor flag and no tracker of the line showed as first live. A second recall in cycle 8 was woken at once (``link_wake_reg`` in cycle 9) while R was the head. In the second case M, with W behind it, was picked to close in cycle 7 as R was linked, and from cycle 9 both R and W showed as first live. A second recall in cycle 10 was linked behind both, so in cycle 11 R and W both pointed to it. The covers ``c_link_handoff``, ``c_link_close`` and ``c_stale_first`` of the reach task describe the same cases from reset, but at 11 cycles and more the bounded search did not reach them within 20 minutes. The directed run was repeated on the restructured unit, before the fix. The first case was unchanged, and in the second W now keeps R as its predecessor, so only R shows as first live and the second recall links behind R alone.

A recall made during a run was not always placed behind the line's last member. Atomics A0, A1 and A2 of one line wait in that order, and A0, picked for execution, passes its line to A1. A0 is then picked to close before A1 has been picked for execution, which the harness allows as a late operand would in the tracker. From the cycle of A0's close until A1 was picked, A1 counted as first live, because its predecessor was closing or gone and it was not a picked atomic, so a recall of the line made then linked behind A1 and ahead of A2. The specification orders it behind A2. Values stayed right, since A1 then wrote memory and A2 read the line again after the recall, but the recall fell between two members of a run. The cover task ``make formal-gha_trk_chain.run_recall`` reached this case from reset in 16 cycles. The unit now leaves a member that holds a passed line out of the first live members, so such a recall takes the tail link. On that RTL the run_recall task checked every trace of up to 16 cycles without reaching the cover of a recall linked ahead of a run member, the order, once and progress proofs pass (234 s, 223 s and 189 s, run by hand with ``make formal-gha_trk_chain.<task>``), and the atomic, recall, exit and hot-line cases pass on both builds. The induction step of the place task still failed after the fix, within seconds, on a state that the design cannot reach. Trackers 3, 1 and 2 were members of one line in that order. Tracker 3, an atomic that held a passed line, counted as handed off in the unit and in the model, but it had not been picked for execution and had passed nothing on, so it was the line's tail with no successor. Tracker 1 behind it had started, and tracker 2 waited behind tracker 1. A recall of the line then linked behind tracker 1, the first live member, ahead of tracker 2, while tracker 3 still made the line a run. An atomic cannot reach that state, because it hands off only by a pass and a pass leaves it pointing to the member that took its line. The place task now holds this as an invariant (see the place task above), and it passes in 89 s (``make formal-gha_trk_chain.place``).

The chain proofs found no other fault in the unit, and none in the pass. Planted faults were run against copies of the unit. With the wake on free changed to ignore the handoff flag, so that a member that has handed off wakes its successor a second time when it is freed, the once proof no longer passes, because its induction step fails on ``a_start_once``. With the head that passes its line no longer counted as handed off, so that its free wakes the member that took the line a second time, the induction step of the once proof fails within seconds on the link invariant that holds the handed-off flags to the model. A bounded check of that copy from reset was stopped at step 11, after 7 minutes, before it reached the free of a head that had passed its line. In simulation (the tracker unit test, small build), the wake on free taken out fires ``a_nothing_lost``, and appends taken out fire the existing ``a_one_head`` and ``a_one_tail``.

The place task was checked against a deliberate test bug as well. A copy of ``gha_trk_chain`` in the build folder was given back the first-live rule from before the fix, under which a member that holds a passed line counts as first live, and the tasks below were run on it with sby. Each of them finds the fault.

============================  ============================================================  ========
Task on the copy              Result                                                        Time
============================  ============================================================  ========
place (k-induction, depth 3)  induction step fails ``a_run_recall_tail``: a member that     13 s
                              holds a passed line shows as first live, with a member of
                              its run behind it, and a recall links between them
place, bounded, 18 steps      ``a_run_recall_tail`` fails at step 16 from reset. A0 in      2,988 s
                              tracker 0 passes its line to A1 in tracker 2 in cycle 10 and
                              is freed in cycle 13, and a recall in tracker 0 links behind
                              A1, ahead of A2 in tracker 3
run_recall (cover)            ``c_run_ahead`` reached at step 16 from reset, in the trace   268 s
                              described above
============================  ============================================================  ========

The bounded check ran with a limit of 3,000 s instead of 600 s, at a load average between 9 and 30, and the other two at a load average between 10 and 20.

The simulation twin of the order proof places a linked recall right after the member it follows, as the proof does. Before this fix, it fired ``a_start_order_handoff`` and ``a_start_order_wake`` under Verilator in ``busy_victim_chains``, ``random_recall``, ``recall_behind_head``, ``dom_exit_late_activity``, ``mem_order_random`` and the tracker unit runs, and never in the simulator. The fault was in the checker and not in the unit. A linked recall's row of older members is copied from the row of the member it follows, and that row could still hold the recall's own tracker index from an earlier use, when the member had arrived while the same tracker served another recall. The recall then counted itself as an older member that waits, and its start fired. For example, in ``busy_victim_chains`` on the small build, recall tracker 4 served the first victim while tracker 18 joined the chain of another line. Tracker 4 was freed, taken by the next recall and linked behind 18, and the handoff from 18 to 4 fired. The row copy now clears the recall's own bit.

The simulator hid the firing because the order assertions called functions that read the model's registers. Those reads are not sampled, and the simulator made them after the clock edge, where the member that starts already shows as begun, while Verilator made them before it. The assertions now read flags that the checker computes on the values of the cycle. With the row fault alone put back into a copy of the checker, the simulator fires the same two assertions in every case of the list above, so the one fault explains all of the firings. The case ``recall_tracker_reuse`` counts recalls started by a member that arrived during the earlier use of their tracker and fails without one, and on that copy it fires ``a_start_order_handoff`` on both builds. With the fixed checker, both simulators pass the cases of the list and the tracker unit runs.

The throttle proof failed on two planted faults in copies of ``gha_ingress``: with the withdrawal of a pulse that a lowered limit no longer allows taken out (``a_throttle_limit``), and with returns held back one credit below the limit (``a_throttle_return``). The data buffer proof failed with the byte overlay inverted, and a bounded check of the same copy gave a trace from reset that fails in cycle 9. The execute proof failed on two planted faults in copies of ``gha_dbuf_exec``: with the forward of a same-beat old value into the ALU tied off, so that a member three cycles behind its predecessor reads its stale slot, and with the line written into the executing slot instead of the successor's. In both the induction step fails on ``a_exec_write`` (204 s and 139 s), and the base case of 6 cycles from reset, too short to reach an execute, passes. With the close pick changed back to lowest first, a bounded check of the close pick harness at 32 trackers failed from reset in cycle 4.

Held recall wakes lengthen the wait for a close beyond N_TRK cycles in the close harness. ``make formal-gha_trk_close.plain`` checks the plain bound, with every cycle counted, at 4 trackers and fails in 10 cycles from reset:

#. Cycle 1: recall R0 (tracker 0, line 1) is made unlinked and starts at once. Tracker 1, which stands for a request, is ready.
#. Cycle 2: tracker 1 is picked to close. Recall R3 (tracker 3, line 1) is linked behind R0, which is ready.
#. Cycle 3: R0 is picked to close. Recall R2 (tracker 2, line 1) finds no live member, because R0 is closing and R3's link is not done yet, so it wants its wake pushed at once.
#. Cycle 4: R0's free wakes R3, and R2's wake meets it and is held. Recall R1 of line 0 takes tracker 1, freed in cycle 3, and finds no live member either.
#. Cycles 5 and 6: R2's and then R1's wake are pushed, and no tracker is picked to close in either cycle. R3 is ready from cycle 5.
#. Cycles 7 to 9: R1, R2 and R3 are picked in turn, so R3 is closing only in cycle 10, five cycles after it became ready.

The trace relies on a recall being ready in the cycle after its wake is pushed, and it makes two recalls of line 1 in consecutive cycles. Neither can happen in the design. ``make formal-gha_trk_close.delay`` requires six cycles from a tracker's start to its ready and finds no failure of the plain bound within 25 cycles at 4 trackers (170 s), and step 25 did not finish within 600 s.

To settle the question we gave the close harness the recall timing of the design, read from ``gha_trk_chain``, ``gha_trk_retire`` and ``gha_bie``. Each value is the earliest the design allows, and a recall may be ready at any later time, as its snoop answers can come late. In the harness a delay of d lets a tracker be ready d + 1 cycles after its start.

========================================  ===========================  ===========================================================
Recall or rule                            Earliest ready (parameter)   Why
========================================  ===========================  ===========================================================
recall that finds no live member and is   12 cycles after its wake is  Its wake op issues in the next cycle and decides at S5 four
woken at once                             pushed (WAKE_DELAY 11)       cycles later. The line is still in the snoop filter, so the
                                                                       decision snoops its holder, the answer comes a cycle later
                                                                       at the earliest and raises the FINAL op in its own cycle,
                                                                       and that op writes the entry at S5 four cycles later.
recall woken by the free of a member of   6 cycles after its wake is   The member ahead may have removed the line, so the wake op's
its line                                  pushed (READY_DELAY 5)       decision may send no snoop and write the entry at once.
unlinked recall                           13 cycles after allocation   It waits for the FILL op, which follows its done report to
                                          (UNLINKED_DELAY 12)          the back-invalidation engine. This value is a rough lower
                                                                       bound, and none of the traces below uses an unlinked recall.
two recalls of one line                   at least 5 cycles apart      Both come from ops of the line's set at S5, and the set
                                          (LINE_GAP 5)                 interlock keeps those 5 cycles apart.
a freed tracker that stands for a         7 cycles after the free      A new request is allocated at S2 in the second cycle after
request                                   (REUSE_DELAY 6)              the free at the earliest, decided at S5, and owes a message.
recall trackers                           N_REQ and up (RC_BASE)       The reserved entries of the requesters take no recall.
========================================  ===========================  ===========================================================

With this timing the plain bound still fails. ``make formal-gha_trk_close.timed`` searches freely at 8 trackers with RC_BASE 2 and fails 20 cycles from reset (41 s at a load average near 11, 298 s near 26). A recall of line 1 is woken at once in cycle 2 and ready from cycle 14. Tracker 1 is ready from cycle 10 and waits while trackers 2 to 7 and 0 are picked. A second recall of line 1 links behind the first in cycle 13, the first is picked in cycle 14, and its free in cycle 16 wakes the second as the wake of a recall of line 0, made in cycle 15 with no live member, arrives. That wake is held, nothing is picked in cycle 17, and tracker 1 is picked in cycle 18, 8 cycles after it became ready.

The same run scales to the builds. ``make formal-gha_trk_close.sched32`` gives the harness a fixed schedule at 32 trackers, with the recall pool from tracker 4, and the solver confirms it against every assumption above. It fails 50 cycles from reset (45 s at a load average near 11, 283 s near 26):

#. Cycle 1: recall H of line 0 takes tracker 12 and finds no live member. Its wake is pushed in cycle 2, so it may be ready from cycle 14.
#. Cycles 2 to 5: recalls of lines 1 to 4 take the recall trackers 4 to 7 in the same way.
#. From cycle 16 tracker 31 is ready, and every other tracker i is ready from cycle 16 + i, so trackers 0 to 12 are picked one a cycle in cycles 16 to 28.
#. Cycle 23: recall A of line 0 takes tracker 4, freed in cycle 22, and links behind H.
#. Cycle 29: recall C of line 2 takes tracker 5, freed in cycle 23, and finds no live member.
#. Cycle 30: H's free wakes A, and C's wake meets it and is held. No tracker is picked in cycle 31.
#. Trackers 13 to 30 are picked in cycles 30 to 47, and tracker 31 in cycle 48, 32 cycles after it became ready.

``make formal-gha_trk_close.sched128`` is the same schedule at 128 trackers, with the recall pool from tracker 16 and H in tracker 24. It needs 146 steps, far more than its 600 s limit allows. Run by hand with a limit of 3,000 s, the solver found the failure at step 146 after 45 minutes, 128 cycles after the last tracker became ready, but writing the trace ran past the limit, so the run closed as a time-out with an incomplete trace file.

The design can therefore keep a ready tracker waiting longer than N_TRK cycles, and the close bound holds only with the held cycles counted out, as proved. All three traces rest on the requests, which the harness does not model. Every tracker that stands for a request has to become ready in time for the pick, one or a few a cycle in the order of the pointer. The design allows that order: a read whose only wait is its CompAck is ready in the cycle after the CompAck, and the requesters choose when to send them. We have not built such a run in a top-level case. The plain bound has therefore been taken out of the bound checker, where it could fire on a correct design. The checker asserts the counted bound (``a_close_bound_run``), which the n32 and n128 tasks prove, and the push of a held wake from the third cycle of a stop (``a_hold_push``), which the hold32 and hold128 tasks prove. Together they give the close bound in cycles of the interface specification (section Latency).

Two deliberate test bugs show that the hold check can fail. Both are test bugs only, each applied to a copy of ``gha_trk_chain`` in the build folder and never to the RTL. Each copy ran the hold task at 32 trackers, bounded checks of the same harness from reset (20 cycles at 32 trackers with two lines, 16 cycles at 8 trackers with four lines, 600 s limit) and the top-level case ``recall_wake_held`` of the small build in the simulator.

==================================================  ======================  ==========================  =========================  ====================================
Deliberate test bug in the copy                     hold task, 32 trackers  bounded check, 32 trackers  bounded check, 8 trackers  ``recall_wake_held``, small build
==================================================  ======================  ==========================  =========================  ====================================
a held wake is never pushed                         induction fails on      ``a_hold_push`` fails       ``a_hold_push`` fails      ``a_hold_push`` fires at time 1905,
(``link_held_push`` tied low)                       ``a_hold_push`` (6 s)   in step 8 (6 s)             in step 8 (2 s)            and the exit never completes
a held wake waits while a new recall wake comes     induction fails on      no failure up to step 9,    ``a_hold_push`` fails      ``a_hold_push`` fires at times 1905
(``link_held_push`` also needs ``!link_wake_reg``)  ``a_hold_push`` (3 s)   time-out at step 10         in step 8 (1 s)            and 9011, the case's own checks pass
==================================================  ======================  ==========================  =========================  ====================================

The second bug leaves the case's own checks passing, so only the new assertion catches it. Its bounded check at 32 trackers ran on the harness before the one-hot invariant was written per tracker, which changes nothing in the hold tasks, and it did not reach the failure. With two lines, a held recall counts as its line's first live member, so a stop there holds at most one recall wake of each line, and with four lines the failure comes 8 cycles from reset. The hold check is not vacuous in the correct unit. ``make formal-gha_trk_close.reach_hold`` runs the close harness at 8 trackers with four lines and reaches a stop in its third cycle (``c_hold_third``) 8 cycles from reset, in 2 s. In the reach task at 32 trackers and two lines the same cover was not reached by step 10 after 7.5 minutes, when we stopped it, so the cover now has its own task and the reach task keeps its two covers. A run by hand at 8 trackers and two lines reached it in 12 cycles.

A planted fault confirms the new check of an append beside a recall link. With the recall's saved successor taken from the member's old successor even when a request appends in the same cycle (``next_save_reg <= next_reg``), ``a_append_link_next`` fires in the tracker unit test (small build, seed 1) at simulation time 204925, before ``a_nothing_lost`` and the drain check fail. A bounded check of the order task on the same copy fails ``a_append_link_next`` 12 cycles from reset. It needed 800 s, so it ran by hand with a longer limit than the proofs have.

Simulation
----------

The bound checker's new assertions (``a_close_bound_run`` and ``a_append_link_next``) passed in ``make test-unit-trk-small``, ``make test-unit-trk-large``, ``make test-unit-trk-recall`` and the top-level tests ``busy_victim_chains`` (small and large), ``random_recall`` and ``recall_behind_head`` (small), run in the simulator. The small unit run includes appends beside recall links on the same member.

On the RTL with the one-prefix close pick, the checker without the plain bound and with ``a_hold_push`` passed in ``make test-unit-trk`` (small, large, recall and the back-invalidation unit) and in these top-level cases of both builds, each run by its result target of the simulator: ``smoke``, ``hot_line``, ``hot_line_modified``, ``hot_line_mixed``, ``random_traffic``, ``random_contention``, ``random_recall`` (seed 37), ``recall_wake_held``, ``recall_tracker_reuse``, ``busy_victim_chains``, ``recall_behind_head``, ``atomic_contention`` (seed 127), ``atomic_walk_lone_slow_b``, ``dom_exit_traffic`` (seed 61), ``throughput_cold``, ``throughput_full``, ``throughput_full_sf``, ``latency_figure``, ``atomic_hot_counter`` and ``mem_order_follow_up``. A whole ``make test-top`` then passed all 286 results on it. The coverage runs under Verilator were not run on it, but ``recall_wake_held`` of the small build passed under Verilator with the checker bound (``make tb-verilator``).

Not proved yet
--------------

The close bound is proved on the close pick alone at 32 and 128 trackers with held recall wakes counted out, and inside the full chain model at four trackers without recalls. The hold tasks bound the stopped cycles by the held wakes that a stop pushes, but no proof bounds the number of recall wakes that can be held while one tracker waits, so that number stays a term of the close bound in cycles of the interface specification. The plain bound of N_TRK cycles does not hold in the design with held recall wakes (see Findings), and the checker no longer asserts it. The top-level case ``recall_wake_held`` holds recall wakes behind free wakes on both builds, and it checks that no close is picked while a wake is held and that every held wake is pushed in a later cycle.

The simulation twin of the order proof places a linked recall right after the member it follows, as the proof does, in every case under both simulators, as described above. DomainExit requests and walk recalls of a requester's lines in the real exit walk are not modelled beyond a free walk op. The time from a wake to its wake op is not bounded, because it depends on the issue pick.

The pass is proved inside the chain model, not with ``gha_trk_atomic`` itself. The rules the harness keeps for the pick and the pass are read from that unit and from the tracker, and neither has a simulation check of its own. A recall of a line may come during its run in the chain proofs, which covers the exit walk's recall of a wildcard line, and the place task proves where such a recall goes. In simulation only the top-level case ``atomic_walk_wildcard_run`` reaches it. The chain checker sees no execute pick, so it cannot check where such a recall goes, and a check of it would have to name ``exec_started`` in the checker's binding. The checker does assert, in simulation, that a pass starts the oldest waiting member of its line and that the run closes in chain order (``a_start_order_pass`` and ``a_pass_close_order``).

The data buffer's execute proof has two slots, so a run has two members and the member three cycles behind that takes the line from the insert stage never passes it on. Runs of three or more, fields wider than two bytes inside the buffer, and the poison, dirty and failure flags of an executed or passed line are not proved, and the execute checks have no simulation twin. The unit's checker asserts that an accepted execute reports done five cycles later (``a_execute_done``), but not what it wrote. The merge proofs let the execute commands of the other slot be anything that does not name the watched slot, so they say nothing about the execute itself.

No proof bounds the wait of a stash FINAL in the tracker's hold register, because the chain harness lets an answer raise an op on the response port in every cycle. The tracker unit testbench fails a stash FINAL that waits more than 16 cycles without such an answer. No proof bounds how long a stash R beat stays held in the data buffer either, and while it is held the R channel waits for every slot. The stash tasks check the merged bytes and strobes, not progress.

The handoff budget of the interface specification (section Latency) has a harness, ``formal/gha_handoff_formal.sv``, but no result. The path runs from the response port through the snoop unit, the tracker's handoff request, the issue pick, the pipeline and the decision back to the snoop fan-out or the AXI master, so the harness wraps the whole top, with N_REQ 2, SF_WAYS 2, SF_SETS 16, N_TRK 8 and N_RD 2. Its watch and its conditions are those of ``gha_handoff_checker``. An answer on the response port that the tracker's armed bits mark as a read head's last, with a successor, no handoff or finalize op queued ahead, its set clear of S2 to S5, its bank free and no walk turn, starts a watch of the successor. The snoop and read paths are sampled in the fourth cycle after the answer, and a first snoop or AR of the successor after the fifth cycle, on a path that was free, fails ``a_handoff_budget``. The register window is left idle, a requester sends a CompAck only after a Comp or CompData for that HTID, and to reach a handoff sooner the harness sends only ReadUnique requests of one line from two requesters, no data from the requesters, and keeps the memory ready.

The harness had not been updated for the atomic units, and before this change ``make formal-gha_handoff.prove`` stopped at elaboration, so the earlier result (traces of up to 26 cycles checked) came from the RTL before far atomics. With the file list mended and the new watch, it checked every trace of up to 20 cycles from reset without a failure, and its 600 s limit ran out in the next step (one run, at a load average near 26, of which the reading of the design took 155 s). A run with ABC's bmc3 engine in its place stopped before the solver, because the AIGER export refuses the constant x bits of the design. ``make formal-gha_handoff.reach`` reached a CompAck that raises a handoff in 18 cycles (295 s) before atomics, but found no successor's snoop under a watch within 23 cycles before its 600 s limit, and it has not been run again. The bounded check therefore shows no case of the budget being met, and it stays in ``FORMAL_UNDECIDED``, outside ``make formal``. An unbounded proof at the top level would need link invariants across the snoop unit, the tracker, the filter and the decision, which we have not written. The path could instead be split at its registers: the handoff request and its issue grant in the answer's cycle (tracker and issue pick), the four cycles from S1 to S5, and the job of the S5 decision leaving through an idle snoop fan-out or AR register in the next cycle.

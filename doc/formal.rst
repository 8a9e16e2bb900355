Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least easily: same-line order, that nothing is lost or duplicated, that credits and stages are never shared, that a chain has one head, and that a ready request or tracker moves on within a bound. Each proof wraps one unit at a small size in a harness under ``formal/``, with its own model of what the unit should do, written from the interface specification. The unit's inputs are free apart from the assumptions listed below. Every proof in ``make formal`` is unbounded. The FIFO and filter proofs use PDR on the bit-level model. The ingress and tracker chain proofs use k-induction (``smtbmc yices``), and the depth in the table is the induction depth, not a bound on the traces covered.

``make formal`` runs every proof as a make job of its own, ``FORMAL_JOBS`` at a time, prints one line a proof and closes with the count of passed and failed proofs. It fails on any failed, undecided or timed-out proof. Every proof has a limit of 600 s.

The same properties run in simulation as concurrent assertions in bound checkers (``gha_fifo_checker``, ``gha_ingress_offer_checker``, ``gha_sf_stage_checker``, ``gha_dbuf_merge_checker`` and ``gha_trk_chain_checker``), next to the units' own checkers, which already hold same-line order and the credit bound of ingress. The link invariants of the k-induction proofs (see below) are proof aids and have no simulation twin.

Proofs
------

====================  ========================================  =================  ============  ==========
Proof                 Property                                  Sizes              Engine        Time
====================  ========================================  =================  ============  ==========
gha_fifo              every entry leaves exactly once, in       DEPTH 3 and 4,     abc pdr       5 s, 15 s
                      order, with its data, and the level is    WIDTH 4
                      right
gha_ingress (order)   an issued request is the oldest of its    N_REQ 2,           k-induction,  62 s
                      requester and no older request of its     SF_SETS 16,        depth 2
                      line is still buffered                    4 lines
gha_ingress (credit)  credits held plus requests buffered       as above           k-induction,  37 s
                      never exceed 4 a requester, and exactly                      depth 2
                      the requests sent with a credit are
                      accepted
gha_ingress (offer)   a head whose older same-line requests     N_REQ 2,           k-induction,  39 s
                      have issued is offered in the same cycle  SF_SETS 16,        depth 2
                      once its bank, set and tracker checks     2 lines
                      pass
gha_sf                no two ops of one set between S2 and S6,  N_REQ 2, N_TRK 8,  abc pdr       7 s 
                      no bank read and written in one cycle,    SF_WAYS 2,
                      no issue before the reset sweep, one      SF_SETS 16
                      grant a cycle
gha_trk_chain         members of a line start in S3 arrival     N_TRK 4,           k-induction,  81 s 
(order)               order, and a line has at most one live    2 lines            depth 3
                      head
gha_trk_chain (once)  every member starts exactly once, is      as above           k-induction,  68 s
                      freed only after it started, and while                       depth 3
                      it waits has an older member of its line
                      that has not handed off
gha_trk_chain         a ready tracker is picked to close        as above           k-induction,  135 s
(progress)            within 4 cycles                                              depth 5
====================  ========================================  =================  ============  ==========

The times are those of one ``make formal`` run with ``FORMAL_JOBS=2`` on 8 shared cores, at a one-minute load average of 8 at the start and 5 at the end. The whole run took 4 min 52 s (450 s of CPU time). An earlier run, before a small clean-up of the chain harness, took 6 min 16 s at a load average of about 17. With ``FORMAL_JOBS=4`` the target should stay well within ten minutes, although that was not measured. The depth of a k-induction proof is the number of cycles over which the induction step assumes the properties, and the base case checks every trace of that length from reset.

The cover task ``make formal-gha_trk_chain.reach`` shows that the chain harness is not vacuous. From reset it reaches an S3 append in 9 cycles, a start by handoff and a start by the free of a predecessor in 10, and three members of one line with the third still waiting in 13 (78 s). It is not part of ``make formal``.

How the models work
-------------------

The FIFO proof follows one token, a data value that is pushed at most once. The harness counts the entries ahead of it, and the token must appear on the output at exactly the pop that empties that count and at no other pop. This covers loss, duplication and reordering at once.

The ingress model keeps one queue a requester, an arrival-order bit for every pair of entries and the credits each requester holds, counted from ``s_req_crd_rtn`` and the accepted requests. A credit pulse can be used by a request in the same cycle. A requester whose DomainExit has been accepted is refused until its next domain entry (``credit_grant``), as the interface specification requires. The buffer releases a same-line successor one cycle after its predecessor issues, and the model allows that cycle, including for a request that arrives in the issue cycle.

Since the request port got its P0 register, PDR no longer closes the ingress proofs within their limit, so they are proved by k-induction with a set of link invariants (``a_link``) that hold the unit's state to the model in every task. A request in the model sits in exactly one of P0 and its buffer, and P0 holds the newest request of its requester. The read and write pointers, the counts and the credits out match the model's queues and credits. Every buffered request and the P0 request carry the model's fields. A buffered request depends exactly on the older buffered requests of its line, and for one cycle more on one that has just issued. The model's arrival order is a strict total order of the requests it holds. With these the induction closes at depth 2. The link invariants are checked like any other assertion, so a wrong one fails the proof rather than weakening it.

The tracker chain harness drives ``gha_trk_chain`` through its own model of the rest of the tracker and of the pipeline. Ops go from an S1 pick (a new request, a granted wake or a granted handoff or finalize op) through S2 to S6, one op a cycle, and the pick keeps to the set interlock, so no op is picked while a non-bubble op of its line is in S2 to S5. A request that S3 appends is a bubble from S4. A new request allocates a free tracker at S2. A new head, a woken member and the successor of a handoff are decided at S5 of their op, and the decision sets any mix of the CompAck, snoop and finalize waits. CompAck and the last snoop answer arrive at any time, and the handoff or finalize op clears its waits at S5. A tracker may be ready only when it is decided and waits for nothing, and a ready tracker stays ready until it closes. Beside this the harness keeps the chains as the specification describes them. It records the members of each line in the order in which they passed S3, which of them have started (as a new head at S3, by the free of their predecessor or by a handoff grant) and which have handed off. The chain proofs use the same approach as ingress, with link invariants on the unit's successor links, tail flags, close and free registers and both index queues, and close at depth 3. The progress proof also keeps the last four close picks and holds them to the waiting trackers, because a tracker picked to close cannot be ready again within four cycles. The close pick is round robin, so the proof also holds the pick's mask to a pointer and bounds the wait of every ready tracker by its distance from that pointer, which falls by at least one in every cycle that it waits. It closes at depth 5.

The snoop filter proof reads the stage occupancy from the ports. S3 is S2 a cycle later and S6 is S5 a cycle later, and every op at S5 is taken to write its row at S6, which is stricter than the design needs.

Assumptions
-----------

* Reset is asserted in the first cycle.
* FIFO: no push while full. A pop of an empty FIFO is allowed and ignored.
* Ingress: line addresses stay below 4 (below 2 for the offer proof), so a line's set is the line itself. Transaction ids use one bit, opcodes are limited to ReadShared, ReadUnique, CleanInvalid and DomainExit, and QOS_AGE stays below 8. ``new_grant`` comes only with ``new_valid``.
* Snoop filter: none beyond reset. The op sources (the exit walk included), the tracker's chain flag and the decision's write command are free.
* Tracker chains: the pipeline and tracker model above. Lines take one bit. Recalls are never allocated (``rc_alloc`` is held low), DomainExit requests are not modelled, and ``hf_grant`` and ``wake_grant`` come only with their valid.
* Data buffer merge: senders use only the data credits that the buffer returned, and ``sweep_done`` stays set once set. One watched slot serves a single WriteUniquePtl for the whole run, so it expects both WrData and SnpRespData, is never cleared and receives no AXI R beat. The other slot, the read clients and every data field are free.

Findings
--------

The S5 entry of the set interlock is redundant. The bank slot already keeps any op of the S5 op's bank, and so of its set, from issuing, and the set proof still passes with S5 taken out of the interlock. The bank rule lets two ops of one bank issue in consecutive cycles, because each uses the port once for its read and once for its write. "At most one op every two cycles" in the microarchitecture note therefore holds as an average, and the proof checks the port itself.

The chain proofs found no fault in the unit. Two planted faults were run against copies of the unit. With the wake on free changed to ignore the handoff flag, so that a member that has handed off wakes its successor a second time when it is freed, the once proof no longer passes, because its induction step fails on ``a_start_once``. A bounded check of the same copy reached 13 cycles without a trace before it was stopped, so no concrete trace was produced. In simulation (the tracker unit test, small build), the wake on free taken out fires ``a_nothing_lost``, and appends taken out fire the existing ``a_one_head`` and ``a_one_tail``.

Not proved yet
--------------

The data buffer merge has a harness (``formal/gha_dbuf_formal.sv``, N_TRK 2) but no result yet, so it is not part of ``make formal``. It follows one byte of one beat of the watched slot (byte 0 of beat 0, and byte 31 of beat 1) and checks that a read on client B after both done reports gives the requester's byte where its strobe is set and the owner's byte elsewhere, with the full strobe, and that a read after the WrData alone gives the requester's strobe and byte. The proofs can be run by hand with ``make formal-gha_dbuf.beat0`` and ``make formal-gha_dbuf.beat1``. On a heavily shared machine the beat 0 proof was undecided at its 600 s limit (PDR at frame 14), and a bounded check with the same harness found no counterexample up to 15 cycles before the same limit. Its simulation twin, ``gha_dbuf_merge_checker``, holds the same two rules over every slot, beat and byte, and runs in the unit and top-level tests. It fired on two planted faults in a copy of the unit (the overlay inverted, and one strobe bit forced). The beat 0 proof was run once more at a load average of about 17 and again timed out at 600 s, with PDR at frame 40, and the beat 1 proof was not run again. Both stay out of ``make formal`` because an undecided proof fails the target. An induction-based proof like those of ingress would need link invariants between the watched slot's model and the buffer's RAM and strobe state, which have not been written.

The tracker chain proofs leave out recalls. A recall is linked behind the first live member of the victim's chain, not at its tail, and its link takes a second cycle, so it needs its own order model. Recall links, the recall's wake at once and the saved successor are covered only by the simulation checker (``gha_trk_chain_checker``), whose arrival order counts recalls as live members of their line but not as members that must start in order. The chain proofs also run at four trackers only, because the index queues need a power of two of at least four. The close bound is proved for four trackers, and the simulation checker asserts N_TRK cycles for any size, which is not proved. The handoff budget of five cycles and the time from a wake to its wake op are not bounded, because they depend on the issue pick.

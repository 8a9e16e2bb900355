Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least easily: same-line order, that nothing is lost or duplicated, that credits and stages are never shared, and that a ready request is offered. Each proof wraps one unit at a small size in a harness under ``formal/``, with its own model of what the unit should do, written from the interface specification. The unit's inputs are free apart from the few assumptions listed below. Every proof is unbounded (PDR on the bit-level model), so no depth is given. ``make formal`` runs every proof as a make job of its own, all of them side by side with one core each, prints one line a proof and closes with the count of passed and failed proofs. It fails on any failed, undecided or timed-out proof. Each proof has its own time limit, so with a core for every proof the target takes no longer than the largest limit (900 s) plus the set-up.

The same properties run in simulation as concurrent assertions in bound checkers (``gha_fifo_checker``, ``gha_ingress_offer_checker``, ``gha_sf_stage_checker`` and ``gha_dbuf_merge_checker``), next to the units' own checkers, which already hold same-line order and the credit bound of ingress.

Proofs
------

================  ==========================================  =================  =========  =======================
Proof             Property                                    Sizes              Engine     Time (``make formal``)
================  ==========================================  =================  =========  =======================
gha_fifo          every entry leaves exactly once, in order,  DEPTH 3 and 4,     abc pdr    16 s
                  with its data, and the level is right       WIDTH 4
gha_ingress       an issued request is the oldest of its      N_REQ 2,           abc pdr    about 150 s
(order)           requester and no older request of its line  SF_SETS 16,
                  is still buffered                           4 lines
gha_ingress       credits held plus requests buffered never   as above           abc pdr    5 s
(credit)          exceed 4 a requester, and exactly the
                  requests sent with a credit are accepted
gha_ingress       a head whose older same-line requests have  N_REQ 2,           abc pdr    487 s alone
(offer)           issued is offered in the same cycle once    SF_SETS 16,
                  its bank, set and tracker checks pass       2 lines
gha_sf            no two ops of one set between S2 and S6,    N_REQ 2, N_TRK 8,  abc pdr    7 s
                  no bank read and written in one cycle, no   SF_WAYS 2,
                  issue before the reset sweep, one grant a   SF_SETS 16
                  cycle
================  ==========================================  =================  =========  =======================

The times were measured with three proofs running at once on 8 shared cores, except the offer proof, which was run alone. It is the slowest by far and has a limit of 900 s, while the others keep 600 s. With the other proofs running beside it, it once ran past 600 s.

How the models work
-------------------

The FIFO proof follows one token, a data value that is pushed at most once. The harness counts the entries ahead of it, and the token must appear on the output at exactly the pop that empties that count and at no other pop. This covers loss, duplication and reordering at once.

The ingress model keeps one queue a requester, an arrival-order bit for every pair of entries and the credits each requester holds, counted from ``s_req_crd_rtn`` and the accepted requests. A credit pulse can be used by a request in the same cycle. The buffer releases a same-line successor one cycle after its predecessor issues, and the model allows that cycle, including for a request that arrives in the issue cycle.

The snoop filter proof reads the stage occupancy from the ports. S3 is S2 a cycle later and S6 is S5 a cycle later, and every op at S5 is taken to write its row at S6, which is stricter than the design needs.

Assumptions
-----------

* Reset is asserted in the first cycle.
* FIFO: no push while full. A pop of an empty FIFO is allowed and ignored.
* Ingress: line addresses stay below 4 (below 2 for the offer proof), so a line's set is the line itself. Transaction ids use one bit, opcodes are limited to ReadShared, ReadUnique, CleanInvalid and DomainExit, and QOS_AGE stays below 8. ``new_grant`` comes only with ``new_valid``.
* Snoop filter: none beyond reset. The op sources, the tracker's chain flag and the decision's write command are free.
* Data buffer merge: senders use only the data credits that the buffer returned, and ``sweep_done`` stays set once set. One watched slot serves a single WriteUniquePtl for the whole run, so it expects both WrData and SnpRespData, is never cleared and receives no AXI R beat. The other slot, the read clients and every data field are free.

Findings
--------

The S5 entry of the set interlock is redundant. The bank slot already keeps any op of the S5 op's bank, and so of its set, from issuing, and the set proof still passes with S5 taken out of the interlock. The bank rule lets two ops of one bank issue in consecutive cycles, because each uses the port once for its read and once for its write. "At most one op every two cycles" in the microarchitecture note therefore holds as an average, and the proof checks the port itself.

Not proved yet
--------------

The data buffer merge has a harness (``formal/gha_dbuf_formal.sv``, N_TRK 2) but no result yet, so it is not part of ``make formal``. It follows one byte of one beat of the watched slot (byte 0 of beat 0, and byte 31 of beat 1) and checks that a read on client B after both done reports gives the requester's byte where its strobe is set and the owner's byte elsewhere, with the full strobe, and that a read after the WrData alone gives the requester's strobe and byte. The proofs can be run by hand with ``make formal-gha_dbuf.beat0`` and ``make formal-gha_dbuf.beat1``. On a heavily shared machine the beat 0 proof was undecided at its 600 s limit (PDR at frame 14), and a bounded check with the same harness found no counterexample up to 15 cycles before the same limit. Its simulation twin, ``gha_dbuf_merge_checker``, holds the same two rules over every slot, beat and byte, and runs in the unit and top-level tests. It fired on two planted faults in a copy of the unit (the overlay inverted, and one strobe bit forced).

The tracker chains (freed once, one head a line, woken once, heads in arrival order) have no proof in this release.

Galago-HA interface specification
=================================

Galago-HA is the home agent of one address slice of a coherent mesh. It keeps the directory state of every line of its slice in an inclusive snoop filter, orders the requests that meet on a line, sends the snoops that keep the requesters' caches coherent, and moves line data between the mesh and memory over AXI4.

A line is 64 bytes, addresses are 48 bits, and a line address is byte address bits 47:6. Requesters hold lines in the MOESI states. The home runs one clock (``clk``) and one synchronous active-low reset (``rst_n``).

Builds
------

One RTL serves two builds, chosen by the top-level parameters of ``gha_top``. No other combination is supported.

=========  ======================  =================================  =================================
Parameter  Meaning                 Large build                        Small build
=========  ======================  =================================  =================================
N_REQ      requesters              16                                 4
SF_WAYS    snoop filter ways       16                                 8
SF_SETS    snoop filter sets       4,096                              1,024
(derived)  snoop filter banks      4                                  4
(derived)  set index width SET_W   12                                 10
N_TRK      trackers                128                                32
(derived)  reserved trackers       one a requester, four for recalls  one a requester, four for recalls
N_RD       memory reads in flight  96                                 24
(derived)  reset sweep             1,024 cycles                       256 cycles
=========  ======================  =================================  =================================

Ports
-----

Every flit port is valid-only. A flit is transferred in each cycle in which its valid is high, and the sender must hold a credit for it. Node ids, transaction ids and the other flit fields have the same width in both builds. In the small build only node ids 0 to 3 are used and HTIDs stay below 32.

=====  ===  =====  ===================================================
Port   Dir  Width  Meaning
=====  ===  =====  ===================================================
clk    in   1      clock, all ports are synchronous to its rising edge
rst_n  in   1      synchronous reset, active low
=====  ===  =====  ===================================================

Request class, requester to home:

=================  ===  =====  ==============================================================================
Port               Dir  Width  Meaning
=================  ===  =====  ==============================================================================
s_req_valid        in   1      a request flit is present
s_req_opcode       in   5      request opcode
s_req_src          in   4      requester id
s_req_txn_id       in   8      requester's transaction id, returned in every answer to it
s_req_qos          in   2      QoS class, 3 is the highest
s_req_addr         in   48     byte address, bits 5:0 are ignored except for an atomic
s_req_atomic_op    in   3      atomic operation of an AtomicStore or AtomicLoad, 0 for other requests
s_req_size         in   3      atomic operand size, log2 of the bytes, 0 for other requests
s_req_stash_valid  in   1      a WriteUniqueFull or WriteUniquePtl carries a stash (cache stashing)
s_req_stash_tgt    in   4      stash target (a requester id) of a write with a stash or of a StashOnce
s_req_crd_rtn      out  N_REQ  bit r pulses once for each request credit returned to requester r
=================  ===  =====  ==============================================================================

Snoop class, home to requester:

================  ===  =====  ===============================================================================
Port              Dir  Width  Meaning
================  ===  =====  ===============================================================================
m_snp_valid       out  1      a snoop flit is present
m_snp_opcode      out  3      snoop opcode
m_snp_tgt         out  4      snooped requester
m_snp_htid        out  7      home transaction id
m_snp_addr        out  48     line address in bits 47:6, bits 5:0 are 0
m_snp_fwd_id      out  4      the requester that receives FwdData or InvAck
m_snp_fwd_txn_id  out  8      that requester's transaction id
m_snp_ack_to_req  out  1      SnpInv only: answer with InvAck to the requester instead of SnpResp to the home
m_snp_crd_rtn     in   1      one pulse for each snoop credit returned by the mesh
================  ===  =====  ===============================================================================

Response class, requester to home:

================  ===  =====  =======================================================
Port              Dir  Width  Meaning
================  ===  =====  =======================================================
s_rsp_valid       in   1      a response flit is present
s_rsp_opcode      in   3      SnpResp, SnpRespPull or CompAck
s_rsp_src         in   4      answering requester
s_rsp_htid        in   7      home transaction id of the snoop or completion answered
s_rsp_txn_id      in   8      SnpRespPull: target's transaction id for the CompData
s_rsp_state       in   3      SnpResp: state the cache keeps (I, S or O)
s_rsp_with_data   in   1      SnpResp: SnpRespData follows on the data class
s_rsp_pass_dirty  in   1      SnpResp: the FwdData sent granted O or M
s_rsp_from_buf    in   1      SnpResp: answered from an eviction buffer
s_rsp_crd_rtn     out  1      one pulse for each response credit returned by the home
================  ===  =====  =======================================================

Response class, home to requester:

=============  ===  =====  =======================================================
Port           Dir  Width  Meaning
=============  ===  =====  =======================================================
m_rsp_valid    out  1      a response flit is present
m_rsp_opcode   out  3      Comp, DBIDResp or CompStale
m_rsp_tgt      out  4      requester
m_rsp_txn_id   out  8      requester's transaction id
m_rsp_htid     out  7      home transaction id
m_rsp_state    out  3      Comp: state granted
m_rsp_ack_cnt  out  4      Comp: number of InvAcks the requester must collect
m_rsp_fwd      out  1      Comp: the data comes as FwdData from the owner
m_rsp_err      out  2      Comp: error code
m_rsp_crd_rtn  in   1      one pulse for each response credit returned by the mesh
=============  ===  =====  =======================================================

Data class, requester to home:

=============  ===  =====  ==========================================================
Port           Dir  Width  Meaning
=============  ===  =====  ==========================================================
s_dat_valid    in   1      a data beat is present
s_dat_opcode   in   2      WrData or SnpRespData
s_dat_src      in   4      sending requester
s_dat_htid     in   7      home transaction id
s_dat_beat     in   1      0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63
s_dat_data     in   256    data, byte i of the beat in bits 8i+7:8i
s_dat_be       in   32     WrData of WriteUniquePtl: bit i set when byte i is written
s_dat_poison   in   1      the beat is poisoned
s_dat_crd_rtn  out  1      one pulse for each data credit returned by the home
=============  ===  =====  ==========================================================

Data class, home to requester:

=============  ===  =====  ===================================================
Port           Dir  Width  Meaning
=============  ===  =====  ===================================================
m_dat_valid    out  1      a data beat is present
m_dat_opcode   out  2      CompData
m_dat_tgt      out  4      requester
m_dat_txn_id   out  8      requester's transaction id
m_dat_htid     out  7      home transaction id
m_dat_beat     out  1      beat number
m_dat_data     out  256    data
m_dat_poison   out  1      the beat is poisoned
m_dat_state    out  3      state granted
m_dat_ack_cnt  out  4      number of InvAcks the requester must collect
m_dat_err      out  2      error code
m_dat_crd_rtn  in   1      one pulse for each data credit returned by the mesh
=============  ===  =====  ===================================================

AXI4 memory master (all standard AXI4 signals, 256-bit data):

============================  =======  =====  =============================================================
Port                          Dir      Width  Value or meaning
============================  =======  =====  =============================================================
m_axi_awvalid, m_axi_awready  out, in  1      write address handshake
m_axi_awid                    out      7      HTID of the writing transaction
m_axi_awaddr                  out      48     line address in bits 47:6, bits 5:0 are 0
m_axi_awlen, m_axi_arlen      out      8      1 (two beats)
m_axi_awsize, m_axi_arsize    out      3      5 (32 bytes a beat)
m_axi_awburst, m_axi_arburst  out      2      1 (INCR)
m_axi_awlock, m_axi_arlock    out      1      0
m_axi_awcache, m_axi_arcache  out      4      0011 (normal, bufferable, modifiable)
m_axi_awprot, m_axi_arprot    out      3      0
m_axi_awqos, m_axi_arqos      out      4      0
m_axi_wvalid, m_axi_wready    out, in  1      write data handshake
m_axi_wdata                   out      256    beat 0 holds bytes 0 to 31
m_axi_wstrb                   out      32     all ones, except for a partial write (see the memory section)
m_axi_wlast                   out      1      set on the second beat
m_axi_bvalid, m_axi_bready    in, out  1      write response handshake
m_axi_bid                     in       7      ID of the write
m_axi_bresp                   in       2      OKAY, EXOKAY, SLVERR or DECERR
m_axi_arvalid, m_axi_arready  out, in  1      read address handshake
m_axi_arid                    out      7      HTID of the reading transaction
m_axi_araddr                  out      48     line address in bits 47:6, bits 5:0 are 0
m_axi_rvalid, m_axi_rready    in, out  1      read data handshake
m_axi_rid                     in       7      ID of the read
m_axi_rdata                   in       256    beat 0 holds bytes 0 to 31
m_axi_rresp                   in       2      OKAY, EXOKAY, SLVERR or DECERR
m_axi_rlast                   in       1      set on the second beat
============================  =======  =====  =============================================================

APB4 register slave, coherence domain and interrupt:

=======================================  ===  =====  ========================================================
Port                                     Dir  Width  Meaning
=======================================  ===  =====  ========================================================
s_apb_psel, s_apb_penable, s_apb_pwrite  in   1      APB4 control
s_apb_paddr                              in   12     byte address within the 4 KiB window
s_apb_pwdata                             in   32     write data
s_apb_pstrb                              in   4      write byte strobes
s_apb_pprot                              in   3      ignored
s_apb_prdata                             out  32     read data
s_apb_pready                             out  1      access complete
s_apb_pslverr                            out  1      unmapped address
dom_req                                  in   N_REQ  bit r: requester r asks to be in the coherence domain
dom_ack                                  out  N_REQ  bit r: requester r is online
irq                                      out  1      level interrupt, OR of the enabled interrupt status bits
=======================================  ===  =====  ========================================================

Reset
-----

The block has one clock domain and one reset, so a reset always covers the whole block. ``rst_n`` must be low for at least two rising edges of ``clk``. Reset clears every piece of control state: the trackers and their chains, the request buffers, every queue, the credit counters of every class, the AXI read and write state, the domain state (``dom_ack`` low), the registers (to the reset values of the register map), the error log, the event counters and the high-water marks. It does not clear RAM contents. The snoop filter rows are rewritten by the reset sweep, and the trace buffer is never read before it is written. The data buffer's bytes reach a port only where they were written for the transaction, with one exception: the bytes of a W beat whose strobe is low can be stale, or unknown in simulation, and the memory must ignore them as AXI4 requires.

We count cycles from cycle 0, the first rising edge at which ``rst_n`` is sampled high. In cycles 0 to 1,023 (large build) or 0 to 255 (small build) the reset sweep writes every snoop filter row as empty with valid check bits. During reset and the sweep no port accepts a transfer. The home returns no credit of any class, holds ``dom_ack`` low and ``s_apb_pready`` low, and drives every valid output low. A transfer that the mesh or the APB master starts in that time waits for its credit or for PREADY. After the sweep the home pulses ``s_rsp_crd_rtn`` and ``s_dat_crd_rtn`` eight times each, one pulse a cycle, starting within 8 cycles of the end of the sweep, and grants request credits to each requester whose ``dom_req`` is high (see the domain section). An APB access that waited for the sweep completes in its first cycle allowed.

A reset in mid-traffic loses every transaction in flight. The caches, the mesh and the memory must be reset together with the home, because after reset the home has granted no credit and knows of no line held. Credit pulses from the mesh while ``rst_n`` is low are ignored. From cycle 0 on, the mesh may return its outbound credits at any time.

Flow control
------------

Request credits belong to each requester. When requester r enters the domain, the home returns four request credits to it by pulsing ``s_req_crd_rtn[r]`` once a cycle for four cycles. A requester spends one credit on each request, and the home returns it with one more pulse when that request leaves its buffer. A request from a requester that is not online, or from one whose DomainExit has been accepted, is dropped and logged (class REQ_OFFLINE), and so is a request from an online requester that holds no credit (class REQ_CREDIT). Neither returns a credit. A source id at or above N_REQ is never online. The credit throttle (register WI_THROTTLE) can hold a requester below four credits.

The home grants the mesh 8 response credits and 8 data credits after the reset sweep, and returns one credit of a class for each flit of that class it takes. It takes one response and one data flit every cycle whatever its internal state, so responses and data always sink. A flit sent without a credit is a protocol violation with an undefined result.

The home's outbound credit counters (snoop, response and data) start at 0 after reset. The mesh returns as many credits of a class as it can buffer, at most 15, with one pulse for each. The home spends one credit on each outbound flit, and each of the two beats of a data message is a flit. It never sends a flit without a credit, and credits are the only flow control on these ports.

Coherence domain
~~~~~~~~~~~~~~~~

A requester is online while its ``dom_ack`` bit is high. It enters the domain by raising ``dom_req[r]``. After the reset sweep, a rising ``dom_req[r]``, or one that is already high when the sweep ends, raises ``dom_ack[r]`` within 4 cycles and returns the four request credits. The first credit pulse comes no earlier than the cycle in which ``dom_ack[r]`` rises. The home snoops only online requesters. A requester leaves with DomainExit (see that section), and it may lower ``dom_req[r]`` only after ``dom_ack[r]`` has fallen. A ``dom_req`` that falls earlier is ignored, and ``dom_ack`` stays high until the exit ends. After an exit the requester enters again only when ``dom_req[r]`` has been low for at least one cycle and rises, and it then gets ``dom_ack[r]`` and four credits as for a first entry.

Messages
--------

Every message of one class uses the same flit fields. The home's ports carry the fields that the home sends or reads, and the two messages that pass between requesters (FwdData and InvAck) use the same formats, with fields that the home's ports lack. A sender's own id goes in ``src`` and the receiver's in ``tgt``. The home's inbound ports have no ``tgt`` and its outbound ports no ``src``, because every flit on them is to or from this home.

Opcodes
~~~~~~~

========  ======  ===============  =====================  ============
Class     Opcode  Message          From                   To
========  ======  ===============  =====================  ============
request   0x0     ReadShared       requester              home
request   0x1     ReadUnique       requester              home
request   0x2     Upgrade          requester              home
request   0x3     WriteBack        requester              home
request   0x4     Evict            requester              home
request   0x5     WriteUniqueFull  requester              home
request   0x6     WriteUniquePtl   requester              home
request   0x7     CleanShared      requester              home
request   0x8     CleanInvalid     requester              home
request   0x9     DomainExit       requester              home
request   0xA     AtomicStore      requester              home
request   0xB     AtomicLoad       requester              home
request   0xC     AtomicSwap       requester              home
request   0xD     AtomicCompare    requester              home
request   0xE     StashOnceShared  requester              home
request   0xF     StashOnceUnique  requester              home
snoop     0x0     SnpFwdShared     home                   owner
snoop     0x1     SnpFwdUnique     home                   owner
snoop     0x2     SnpInv           home                   holder
snoop     0x3     SnpCleanInv      home                   holder
snoop     0x4     SnpCleanShared   home                   owner
snoop     0x5     SnpStashUnique   home                   stash target
snoop     0x6     SnpStashShared   home                   stash target
response  0x0     Comp             home                   requester
response  0x1     DBIDResp         home                   requester
response  0x2     CompStale        home                   requester
response  0x3     SnpResp          snooped requester      home
response  0x4     CompAck          requester              home
response  0x5     InvAck           invalidated requester  requester
response  0x6     SnpRespPull      stash target           home
data      0x0     CompData         home                   requester
data      0x1     WrData           requester              home
data      0x2     SnpRespData      snooped requester      home
data      0x3     FwdData          owner                  requester
========  ======  ===============  =====================  ============

The request opcode is 5 bits wide. It was widened from 4 bits when cache stashing took the last two free codes, because the persistent-memory flush planned next needs codes of its own. Every code below 0x0E kept its meaning. Request opcodes 0x10 to 0x1F are illegal, and so are the unused snoop and response opcodes. The four opcodes 0xA to 0xD are the atomics and 0xE and 0xF the stash requests. The snoop opcode field keeps its 3 bits, because the two stash snoops fit in its free codes. The state encoding is I = 0, S = 1, E = 2, O = 3, M = 4. The error code is OK = 0, DATA = 1 (poisoned data, in a CompData or in the WrData of a WriteUnique, a failed memory write, or an atomic that was not applied) and PROTOCOL = 2 (the request was not served).

Identifiers
~~~~~~~~~~~

The requester's transaction id (``txn_id``) is chosen by the requester and returned unchanged in every Comp, DBIDResp, CompStale, CompData, FwdData and InvAck for that request. The home does not check it. A stash target chooses the ``txn_id`` of its SnpRespPull in the same way, and the home returns it in the CompData of the stash. The home transaction id (HTID) is the index of the tracker that serves the transaction, 0 to N_TRK - 1. Every snoop, Comp, DBIDResp, CompStale and CompData carries it, and every SnpResp, SnpRespPull, SnpRespData, CompAck and WrData sent for that transaction must return it. An HTID names one transaction from its first message to its last, and the home reuses it afterwards. HTIDs 0 to N_REQ - 1 are each requester's reserved tracker, N_REQ to N_REQ + 3 belong to recalls (victim recalls and the recalls of the exit walk), and the rest form the shared pool.

Fields of each message
~~~~~~~~~~~~~~~~~~~~~~

A field not listed for a message is 0, and a receiver ignores it.

==============================  ==========================================================================================================================================================================================
Message                         Fields
==============================  ==========================================================================================================================================================================================
request                         src, txn_id, qos, addr (ignored for DomainExit), atomic_op and size (atomics only), stash_valid (WriteUniqueFull and WriteUniquePtl only) and stash_tgt (when the request carries a stash)
SnpFwdShared, SnpFwdUnique      tgt (the owner), htid, addr, fwd_id (the requester), fwd_txn_id (its txn_id)
SnpInv                          tgt, htid, addr, ack_to_req, and fwd_id and fwd_txn_id when ack_to_req is set
SnpCleanInv, SnpCleanShared     tgt, htid, addr
SnpStashUnique, SnpStashShared  tgt (the stash target), htid, addr
Comp                            tgt, txn_id, htid, state, ack_cnt, fwd, err
DBIDResp, CompStale             tgt, txn_id, htid
SnpResp                         src, htid, state, with_data, pass_dirty, from_buf
SnpRespPull                     src (the stash target), htid (from the stash snoop), txn_id (chosen by the target)
CompAck                         src, htid
InvAck                          src (the invalidated requester), tgt (the snoop's fwd_id), txn_id (the snoop's fwd_txn_id), htid (the snoop's htid)
CompData                        tgt, txn_id, htid, beat, data, poison, state, ack_cnt, err
WrData                          src, htid (from the DBIDResp), beat, data, be, poison
SnpRespData                     src, htid (from the snoop), beat, data, poison
FwdData                         src (the owner), tgt (the snoop's fwd_id), txn_id (the snoop's fwd_txn_id), htid (the snoop's htid), beat, data, poison, state
==============================  ==========================================================================================================================================================================================

Comp carries the granted state only for an Upgrade (M). Every other Comp grants nothing and carries I, whether it is sent at once or after snoops and a memory write (a WriteUnique, CleanShared or CleanInvalid). When ``fwd`` is set the state comes with FwdData, and the requester ignores the state field of the Comp. ``ack_cnt`` is the number of SnpInv with ``ack_to_req`` that the home sent for the transaction, 0 to 15. The CompData of a read or of a stash grants E or S, and that of an atomic carries I with ``ack_cnt`` 0. FwdData grants S or O for SnpFwdShared and E or M for SnpFwdUnique.

A data message is two flits, beat 0 (bytes 0 to 31) and beat 1 (bytes 32 to 63), and byte i of a beat sits in data bits 8i+7:8i. The two exceptions are the operand of an atomic (WrData) and the old value that an atomic returns (CompData), which are one flit each (see the next section). The home sends beat 0 of a CompData first and beat 1 after it, and a testbench must accept beats of other CompData messages between them. Inbound beats may come in either order and mixed with beats of other messages, because the home places each by its HTID and beat number. ``be`` matters only for the WrData of a WriteUniquePtl. The home treats every other inbound data message as a full line, apart from an atomic's operand.

A transaction receives dirty data from at most one requester, so a second SnpRespData for one HTID is unexpected. The home sends Comp, DBIDResp, CompStale, CompData and snoops. It takes SnpResp, SnpRespPull, CompAck, WrData and SnpRespData. Any other opcode on an inbound port, and any SnpResp, SnpRespPull, CompAck or data beat that its HTID's tracker does not expect, is dropped and logged (class UNEXPECTED_RSP or UNEXPECTED_DAT) and still returns its credit. The home matches an answer to its transaction by HTID, not by source, except for the stash target's answers listed under Errors of a stash. A SnpResp, CompAck or data beat from a requester that the transaction did not ask, or a second answer to one snoop, is a protocol violation with an undefined result.

Atomic requests
~~~~~~~~~~~~~~~

An atomic asks the home to apply an operation to one field of a line, so that a contended counter or lock never travels from cache to cache. The home collects the line from memory and from any cache that holds it, applies the operation once, returns the old value of the field to the requester (except for AtomicStore), and leaves no cache holding the line.

The field is N = 2^size bytes long, starts at byte addr[5:0] of the line, and is little-endian. addr[5:0] must be a multiple of N, so the field lies within one beat, and addr[5] names that beat. V is the field's old value and D the operand. AtomicCompare carries a compare value C and a swap value W of N bytes each.

=============  ======================  =========  ==========================  ===========
Opcode         size                    atomic_op  New field value             Returns
=============  ======================  =========  ==========================  ===========
AtomicStore    0 to 3 (1 to 8 bytes)   0 to 7     op(V, D)                    nothing
AtomicLoad     0 to 3 (1 to 8 bytes)   0 to 7     op(V, D)                    V
AtomicSwap     0 to 3 (1 to 8 bytes)   0          D                           V
AtomicCompare  0 to 4 (1 to 16 bytes)  0          W if V equals C, else V     V
=============  ======================  =========  ==========================  ===========

====  ====  ===================================================
Code  Name  op(V, D)
====  ====  ===================================================
0     ADD   V + D modulo 2^(8N)
1     CLR   V AND NOT D
2     EOR   V XOR D
3     SET   V OR D
4     SMAX  the larger of V and D, as signed N-byte integers
5     SMIN  the smaller of V and D, as signed N-byte integers
6     UMAX  the larger of V and D, as unsigned N-byte integers
7     UMIN  the smaller of V and D, as unsigned N-byte integers
====  ====  ===================================================

An atomic is malformed when its size is out of range for its opcode, when addr[5:0] is not a multiple of N, or when an AtomicSwap or AtomicCompare carries a nonzero atomic_op. The home finds this on arrival and answers with Comp (state I, ``err`` PROTOCOL) at the request's first decision. A malformed atomic gets no DBIDResp, the requester sends no WrData for it, and it is logged as ATOMIC_MALFORMED.

A well-formed atomic gets DBIDResp, and the requester then sends its operand as one WrData beat with the HTID of the DBIDResp and ``beat`` = addr[5]. The operand sits in the beat as follows.

* For AtomicStore, AtomicLoad and AtomicSwap, D sits in byte lanes addr[4:0] to addr[4:0] + N - 1.
* For AtomicCompare, the operand fills the 2N-byte window, aligned to 2N, that contains the field. C sits in the field's own N bytes at addr[4:0], and W in the other half of the window. A 16-byte compare fills the whole beat.

``be`` marks the operand's bytes. The home ignores ``be`` and every byte outside the operand, and it takes the operand's position from the request. An operand sent on the other beat is treated as a poisoned operand (see the errors section), and a second WrData beat for the same HTID is unexpected (UNEXPECTED_DAT).

AtomicLoad, AtomicSwap and AtomicCompare complete with a CompData of a single beat, ``beat`` = addr[5], carrying V in the field's byte lanes and 0 in every other byte. For AtomicCompare V returns where C was sent. AtomicStore completes with Comp. Both carry state I, ``ack_cnt`` 0 and ``err`` OK or DATA, and the Comp has ``fwd`` clear. The requester sends no CompAck for an atomic.

For example, an AtomicLoad ADD with size 2 and addr[5:0] = 0x28 works on bytes 40 to 43 of the line. Its operand is in bits 95:64 of a WrData beat 1, and its CompData is beat 1 with V in bits 95:64 and every other bit 0. An AtomicCompare with size 2 and addr[5:0] = 0x2C has the window of bytes 40 to 47, so C goes in bits 127:96 and W in bits 95:64 of beat 1, and V comes back in bits 127:96. A 16-byte AtomicCompare at 0x10 carries C in bytes 16 to 31 and W in bytes 0 to 15 of beat 0.

Requester rules
---------------

The home relies on the requesters to keep these rules, and the cache models of a testbench must keep them too.

1. A requester accepts snoops, responses and data at all times, whatever its own requests are waiting for.
2. E, M and O lines are never dropped silently. An E line leaves with Evict and an M or O line with WriteBack. An S line may be dropped silently or with Evict.
3. A requester keeps the data of a line it evicts in an eviction buffer until the home answers the Evict (Comp) or the WriteBack (DBIDResp or CompStale), and it answers snoops from that buffer as the snoop table below says. Once the buffer has answered one snoop, the line counts as invalid at that requester, and any later snoop gets an answer without data.
4. A requester sends no new request for a line while its own WriteBack or Evict of that line is outstanding.
5. A read (ReadShared, ReadUnique or Upgrade) completes when the requester has its data, the home's completion and as many InvAcks as the completion's ``ack_cnt``. Only then does it send CompAck. InvAcks can arrive before the completion and are counted from the start. More InvAcks than ``ack_cnt`` is a protocol error, which the testbench reports. An Upgrade can complete with data (CompData, or Comp with ``fwd`` and then FwdData), and the requester must then take that data. A completion with ``err`` = PROTOCOL needs no CompAck.
6. Before leaving, a requester writes back or evicts every E, M and O line it holds, then sends DomainExit as its last request. It comes back online with an empty cache.
7. A requester sends the operand of a well-formed atomic as one WrData beat after the atomic's DBIDResp, and sends no CompAck for an atomic. It answers every snoop while its atomic is outstanding, as rule 1 says, because the home may snoop the requester's own copy before it can execute the atomic.
8. A stash target pulls only when it holds no copy of the line, has no request of its own for the line outstanding, whatever the opcode, and has a buffer for the data. Otherwise it declines, and it may decline at any time. From the pull until it sends its CompAck it sends no request for the line. A WriteUnique of its own waiting behind the stash would otherwise be overtaken by the stashed data.
9. A requester that is leaving the domain declines every stash. It sends DomainExit only after every stash it pulled has completed and the line has left its cache again under rule 6.

A requester with an Upgrade outstanding keeps its S or O copy until the Comp arrives, unless a snoop invalidates it, and never drops it silently. Its presence bit is still set, so the home answers with a Comp without data, and a requester that had dropped the line would have nothing to complete with. The home cannot detect this.

A requester normally sends an atomic for a line it holds in I or S, but it may hold the line in any state by the time the home serves the atomic. Its own ReadShared or Upgrade, ahead of the atomic in the line's order, can make it the owner, and the home then snoops it like any other holder. Its copy is gone when the atomic completes. For example, a requester in S that sends an atomic and then an Upgrade of the line loses its copy to the atomic's SnpInv, and its Upgrade is then served as a ReadUnique with data.

The WrData of a WriteBack is sent after its DBIDResp, and a CompStale releases the buffer without data. A WriteUniqueFull or WriteUniquePtl sends its two WrData beats after its DBIDResp. A requester never has two snoops of one line outstanding from the home, because the home starts the next transaction of a line only after the previous one has all its answers.

Snoop answers
~~~~~~~~~~~~~

The table gives the answer of a requester in each state, or with an eviction buffer for the line that has not answered yet. "WB buffer" and "Evict buffer" are the buffers of rule 3. A requester in I with no buffer, or with a buffer that has already answered, answers like I.

==============  ==================  =========  =================  ==========================================================
Snoop           Holder              Goes to    FwdData to fwd_id  SnpResp to home
==============  ==================  =========  =================  ==========================================================
SnpFwdShared    M                   O          grants S           state O
SnpFwdShared    O                   O          grants S           state O
SnpFwdShared    E                   O (clean)  grants S           state O
SnpFwdShared    WB buffer           answered   grants O           state I, pass_dirty, from_buf
SnpFwdShared    Evict buffer        answered   grants S           state I, from_buf
SnpFwdUnique    M or O              I          grants M           state I, pass_dirty
SnpFwdUnique    E                   I          grants E           state I
SnpFwdUnique    WB buffer           answered   grants M           state I, pass_dirty, from_buf
SnpFwdUnique    Evict buffer        answered   grants E           state I, from_buf
SnpInv          M, O, E or S        I          none               state I, or InvAck to fwd_id when ack_to_req
SnpInv          WB or Evict buffer  answered   none               state I with from_buf, or InvAck to fwd_id when ack_to_req
SnpInv          I                   I          none               state I, or InvAck to fwd_id when ack_to_req
SnpCleanInv     M or O              I          none               state I, with_data, then SnpRespData
SnpCleanInv     E or S              I          none               state I
SnpCleanInv     WB buffer           answered   none               state I, with_data, from_buf, then SnpRespData
SnpCleanInv     Evict buffer        answered   none               state I, from_buf
SnpCleanInv     I                   I          none               state I
SnpCleanShared  M or O              S          none               state S, with_data, then SnpRespData
SnpCleanShared  E or S              S          none               state S
SnpCleanShared  WB buffer           answered   none               state I, with_data, from_buf, then SnpRespData
SnpCleanShared  Evict buffer        answered   none               state I, from_buf
SnpCleanShared  I                   I          none               state I
==============  ==================  =========  =================  ==========================================================

Every snoop without ``ack_to_req`` gets exactly one SnpResp, or for a stash snoop either one SnpResp or one SnpRespPull, and SnpRespData comes in addition when ``with_data`` is set. SnpInv never carries data. The home sends forwarding snoops and SnpCleanShared only to the recorded owner, so the rows for a forward to S or I do not occur. A requester that meets one anyway answers SnpResp with state I and no data, and the transaction then hangs, which the testbench reports.

Home behaviour
--------------

The directory entry of a line holds a presence vector P, with one bit a requester, and an optional owner that holds the line in E, M or O. The owner's bit is always set, and an entry whose presence vector becomes empty is removed. Every line held in any state by any requester has its bit set (a wildcard way counts as holding every bit), so the snoop filter is inclusive. The home cannot tell E from M, because E turns into M silently.

The home serves the transactions of one line one at a time. When a transaction starts, the home reads the entry, sends its snoops, memory accesses and immediate answers, and writes the entry. When the transaction sends no snoop, that write is already the final entry. Otherwise the first write only adds the requester's bit where the flow gives it a copy, and the final entry is written after the caches have answered, because a bit may be cleared only once its cache has confirmed. The next transaction of the line starts after the previous one has received every answer it waits for (CompAck for a read, every SnpResp, SnpRespData and WrData, the memory read data and the B response of its memory write) and has sent every message it owes. The one exception is an atomic that takes the line passed on by the atomic before it (see runs of atomics below).

Outcomes
~~~~~~~~

R is the requester, X the recorded owner and P the presence vector. P - R is P without R, and "size of" counts requesters. "Sharers" means an entry with no owner. All snoops go to online requesters only. "Acks to R" means SnpInv with ``ack_to_req`` set, whose InvAcks go to R and are counted in ``ack_cnt``. "Acks to home" means snoops answered by SnpResp to the home.

================  ========================  ========================================================================================================================================================  =====================================================  =======
Request           Directory                 Home sends                                                                                                                                                Final entry                                            R sends
================  ========================  ========================================================================================================================================================  =====================================================  =======
ReadShared        no entry                  AR, CompData grants E                                                                                                                                     P = {R}, owner R                                       CompAck
ReadShared        sharers, R in P or not    AR, CompData grants S                                                                                                                                     P + R, no owner                                        CompAck
ReadShared        owner X, X not R          SnpFwdShared to X, Comp with fwd                                                                                                                          P + R, owner X, or see the forward rules               CompAck
ReadShared        owner R                   Comp with err PROTOCOL, logged                                                                                                                            unchanged                                              nothing
ReadUnique        no entry                  AR, CompData grants E, ack_cnt 0                                                                                                                          P = {R}, owner R                                       CompAck
ReadUnique        sharers                   AR, SnpInv to P - R with acks to R, CompData grants E with ack_cnt = size of P - R                                                                        P = {R}, owner R                                       CompAck
ReadUnique        owner X, X not R          SnpFwdUnique to X, SnpInv to P - R - X with acks to R, Comp with fwd and ack_cnt = size of P - R - X                                                      P = {R}, owner R                                       CompAck
ReadUnique        owner R                   Comp with err PROTOCOL, logged                                                                                                                            unchanged                                              nothing
Upgrade           R in P                    SnpInv to P - R with acks to R (an owner X included), Comp grants M with ack_cnt = size of P - R                                                          P = {R}, owner R                                       CompAck
Upgrade           R not in P                served as ReadUnique in the same directory state                                                                                                          as ReadUnique                                          CompAck
WriteBack         owner R                   DBIDResp, then after WrData a full-line memory write                                                                                                      R removed, no owner                                    WrData
WriteBack         owner not R, or no owner  CompStale, no memory write                                                                                                                                R removed if present                                   nothing
Evict             any                       Comp                                                                                                                                                      R removed, owner removed if R                          nothing
WriteUniqueFull   no entry                  DBIDResp, full-line memory write, Comp after B                                                                                                            no entry                                               WrData
WriteUniqueFull   entry                     SnpInv to every requester in P with acks to home, DBIDResp, full-line memory write, Comp after B and every SnpResp                                        no entry                                               WrData
WriteUniquePtl    no entry or sharers       as WriteUniqueFull, memory write with R's byte strobes                                                                                                    no entry                                               WrData
WriteUniquePtl    owner X                   SnpCleanInv to X and SnpInv to P - X with acks to home, DBIDResp, memory write, Comp after B and every SnpResp                                            no entry                                               WrData
CleanShared       no entry or sharers       Comp                                                                                                                                                      unchanged                                              nothing
CleanShared       owner X                   SnpCleanShared to X with ack to home, full-line memory write if X sends data, Comp after the SnpResp and B                                                P, no owner, X removed if it answered from its buffer  nothing
CleanInvalid      no entry                  Comp                                                                                                                                                      no entry                                               nothing
CleanInvalid      entry                     SnpCleanInv to the owner, SnpInv to the other requesters in P, acks to home, full-line memory write if data comes, Comp after every SnpResp and B         no entry                                               nothing
DomainExit        any                       see the domain exit section                                                                                                                               see that section                                       nothing
StashOnce         any                       see the cache stashing section                                                                                                                            see that section                                       nothing
atomic            no entry                  DBIDResp, AR, completion once the operand and both R beats are in                                                                                         no entry                                               WrData
atomic            sharers, R in P or not    DBIDResp, AR, SnpInv to every requester in P with acks to home, completion once the operand, both R beats and every SnpResp are in                        no entry                                               WrData
atomic            owner X, X may be R       DBIDResp, AR, SnpCleanInv to X and SnpInv to P - X with acks to home, completion once the operand, both R beats and every SnpResp and SnpRespData are in  no entry                                               WrData
atomic            wildcard set              DBIDResp, AR, SnpCleanInv to every online requester with acks to home, completion as for an owner                                                         no entry, no way taken                                 WrData
malformed atomic  any                       Comp with err PROTOCOL, logged, no DBIDResp                                                                                                               unchanged                                              nothing
illegal opcode    any                       Comp with err PROTOCOL, logged                                                                                                                            unchanged                                              nothing
================  ========================  ========================================================================================================================================================  =====================================================  =======

In the ReadUnique, Upgrade and sharer rows, when the set of SnpInv targets is empty the transaction sends no snoop, ``ack_cnt`` is 0, and the final entry is written at once. Otherwise the entry first holds P + R, and the final entry is written after CompAck. Note that the requester of a WriteUnique, CleanShared, CleanInvalid or atomic is snooped like any other holder when its own bit is set.

An Upgrade grants M rather than E. An owner in O may be among the invalidated requesters, and its dirty data then lives on only in R's copy, which an E line could drop with a clean Evict.

For a WriteUniquePtl whose owner sends dirty data, the home merges R's bytes over the owner's line and writes the full line with all strobes set. When the owner answers without data, the home writes R's bytes alone with R's strobes. The result is the same in either arrival order of WrData and SnpRespData.

In the atomic rows, "atomic" stands for any of AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare, and the completion is a CompData with the old value, or a Comp for AtomicStore. The home reads memory even when there is an owner, because it cannot tell E from M. When X sends dirty data, each beat of it replaces the memory data of the same beat, in either arrival order. The atomic executes only when everything its row waits for is in. Until then a sharer may still be reading its old copy, or an E owner may still turn its copy into M and answer with dirty data. After the completion the home writes the full new line to memory with all strobes set, unless it passes the line to the next atomic (see runs of atomics below). The final entry is written once every SnpResp is in, and it removes the line's entry. An atomic never creates an entry and never recalls a victim, and after it no cache holds the line.

An atomic from the recorded owner is served by the owner row with X = R, unlike a ReadShared or ReadUnique, because the requester rules let R become the owner through its own earlier request. R then answers SnpCleanInv with its dirty data if it has written the line.

StashOnce stands for StashOnceShared and StashOnceUnique. A WriteUniqueFull or WriteUniquePtl that carries a stash is served by its own row, with the additions that the cache stashing section gives.

Forward rules
~~~~~~~~~~~~~

After a SnpFwdShared the home looks at the owner's SnpResp. When X kept the line (state O, ``from_buf`` clear), the entry stays P + R with owner X. When X kept state I (it answered from its eviction buffer and ``from_buf`` is set), X is removed. R then becomes the owner if ``pass_dirty`` is set (R got O from a WriteBack buffer), and otherwise the line has no owner (R got S from an Evict buffer). A CleanShared follows the same rule for X's bit and always leaves the line without an owner. After a SnpFwdUnique the final entry is P = {R} with owner R whatever X answered.

A forwarded read ends on the last of R's CompAck and X's SnpResp (with its SnpRespData where flagged), which can arrive in either order. The final entry is written only then.

Runs of atomics
~~~~~~~~~~~~~~~

When atomics to one line wait behind each other, the home hands the new line from each one straight to the next instead of writing it to memory and reading it back. We call such a sequence a run. Its first member is served by its row of the outcome table. When a member's result is computed, the request that follows it in the line's order at that moment decides where the new line goes.

1. The next request is a well-formed atomic. It takes the new line as its old line, executes as soon as its operand is in, and sends its completion. It sends no snoop and no AR, because no cache can hold the line by then. The member that passed the line writes no memory, whatever its errors.
2. The next request is anything else, or there is none yet. The member writes the full new line to memory with all strobes set, and the line's next request is served after the B, as after any write.

A run of k atomics therefore makes one memory read and at most one memory write, and every member completes as soon as its result is computed, without waiting for memory. Every atomic gets its DBIDResp at its first decision, whether it arrives at an idle line or behind other requests, so the operands of waiting atomics are at the home before their turn.

For example, requesters 1, 2 and 3 send AtomicLoad ADD with operands 1, 2 and 3, in that order, to a line that no cache holds and that holds 10 in memory. Each of them gets its DBIDResp soon after its request. The home reads the line once and returns 10 to requester 1, 11 to requester 2 and 13 to requester 3, and after the third completion it writes 16 to memory. A ReadShared that arrived after the third atomic is served after the B and reads 16.

An atomic that arrives after a member has chosen case 2 waits for that member's B, reads memory and starts a new run. This is slower but returns the same values. A testbench cannot see from the ports when a member makes its choice, so it must accept either case whenever an atomic arrives while a run executes.

A recall of the line (for a victim or for the exit walk) can be ordered behind the first member only while that member still has the line's entry. The recall then becomes the member's successor, and the member takes case 2. A member gives up the entry before it passes the line, and a recall is never ordered between two members that pass the line. A recall that comes after the first member has given up the entry is ordered behind the line's last request instead, ahead of any request that arrives later, and that request takes case 2 when it is an atomic.

Victim recall
~~~~~~~~~~~~~

A request that misses needs a way of its set. A free way is taken first. When the set is full the home chooses a victim line among the valid, enabled, correctable ways that no other waiting request has reserved. It prefers ways that are not busy (below), and among those lines with no owner, and it uses pseudo-LRU within the preferred class. The chosen way is reserved for the waiting request, and no other miss takes it, even when the victim leaves the way early. The victim stays in the snoop filter until its recall ends, so inclusion holds throughout.

A way is busy while a transaction holds it. The home decides each transaction once it has read the line's entry (a request that waits behind another one of its line is decided when its turn comes), and these transactions hold a way:

* a request whose line sits in a way when it is decided holds that way, whatever its flow,
* a request that misses holds the way it takes, a free way or the line's own empty way, and a miss that reserves a victim's way holds it as reserved rather than busy until its entry is written,
* a recall holds its victim's way,
* a request woken behind a finished transaction of its line holds that transaction's way until its own decision, which replaces it.

A holder keeps its way from the cycle after its decision (for a recall, the cycle after the decision of its miss) up to and including the cycle in which its HTID is released. It keeps it even when its own entry write empties the way or another line is written into it meanwhile, so a way can be busy for a line that has no transaction left. A request that is decided without a way, such as a miss that waits for a retry, a wildcard broadcast, an Evict of a line with no entry or an atomic of a line with no entry, holds none. An atomic that takes a passed line is not decided at all and holds no way either.

The recall is a transaction of its own with an HTID from the recall or shared pool. It sends SnpCleanInv to the victim's owner and SnpInv to its other holders, all with acks to home, writes any dirty data to memory, and removes the victim. Then the waiting request's entry is written into the way. The request's memory read leaves at once whatever happens to its way, and its CompData waits until its entry is written. When every candidate way is busy, the waiting request takes one of them anyway. Its recall is then ordered directly behind the transaction that the victim line is serving, ahead of any request waiting for that line, and it sends no snoop when the way no longer holds the victim by its turn. If the victim line has no transaction left by then, the recall starts at once as for an idle victim, one op later. In every case the waiting request's entry (P = {R}, owner R) is written into the way before its CompData leaves, and the CompData grants E.

Uncorrectable entry
~~~~~~~~~~~~~~~~~~~

A way with an uncorrectable error is a wildcard. It is never a victim, and it stays a wildcard until the next reset sweep. A request whose line misses every good way of a set that holds a wildcard treats the line as present everywhere. This holds for every request except an atomic and a StashOnce, an Evict and a WriteBack included. The home sends SnpCleanInv to every online requester, the requester included, with acks to home, writes any dirty data to memory, and then serves the request as a miss (memory read and a new entry in a good way). An atomic is the exception. It reads memory alongside the broadcast, takes any dirty data as its old line, and creates no entry. The error is logged once it is found (class SF_UNCORRECTABLE), and a line found in a good way is served normally. When every way of the set is a wildcard, the request is served as a miss without an entry, because the wildcard already counts as holding every bit, and a stash that it carries is dropped.

Errors
~~~~~~

=======================================================  ==================================================================================================  ==============================
Event                                                    Seen at the ports                                                                                   Log class
=======================================================  ==================================================================================================  ==============================
read from the recorded owner                             Comp with err PROTOCOL                                                                              READ_FROM_OWNER
illegal request opcode                                   Comp with err PROTOCOL                                                                              ILLEGAL_OPCODE
malformed atomic                                         Comp with err PROTOCOL, no DBIDResp                                                                 ATOMIC_MALFORMED
request from a requester that is not online              dropped, no credit returned                                                                         REQ_OFFLINE
request after the requester's DomainExit                 dropped, no credit returned                                                                         REQ_OFFLINE
request beyond the requester's credits                   dropped, no credit returned                                                                         REQ_CREDIT
unexpected response or data                              dropped, credit returned                                                                            UNEXPECTED_RSP, UNEXPECTED_DAT
AXI read error (SLVERR or DECERR on either R beat)       both CompData beats poisoned with err DATA                                                          AXI_READ
AXI write error                                          Comp with err DATA when the request owes a Comp after its write                                     AXI_WRITE
poisoned WrData of a WriteUnique                         Comp with err DATA, memory written with the data as sent                                            not logged
poisoned operand of an atomic, or one on the other beat  err DATA to that atomic alone, field unchanged                                                      not logged
poisoned SnpRespData beat for an atomic                  err DATA and a poisoned CompData beat to every atomic of the run, field unchanged                   not logged
AXI read error for an atomic, no owner data              err DATA and a poisoned CompData beat to every atomic of the run, field unchanged, no memory write  AXI_READ
AXI write error of a run                                 none, the completions have left                                                                     AXI_WRITE
correctable snoop filter error                           none, corrected and written back                                                                    SF_CORRECTED
uncorrectable snoop filter error                         wildcard broadcast as above                                                                         SF_UNCORRECTABLE
=======================================================  ==================================================================================================  ==============================

A poisoned CompData of a read is otherwise a normal completion, so the requester sends CompAck and the entry is updated as usual. Apart from the line of an atomic, the home keeps no poison for inbound data, and a poisoned WrData or SnpRespData beat is written to memory as received. A WriteUnique whose WrData carries poison on either beat gets err DATA in its Comp, which is the only place the poison is reported. A WriteBack has no Comp and SnpRespData no completion of its own, so their poison is lost.

An atomic works on a line whose every beat comes from X's SnpRespData when X sends data and from memory otherwise, and an R beat with SLVERR or DECERR counts as a poisoned beat. The line is poisoned when either beat is, and it keeps its poison when it is passed along a run. A poisoned line leaves the field unchanged, and every atomic that works on it, the members it is passed to included, gets ``err`` DATA, with its CompData beat poisoned. A poisoned operand also leaves the field unchanged, but only its own atomic gets ``err`` DATA, and its CompData beat is not poisoned because V is good. The member that ends the run writes a poisoned line from X's SnpRespData to memory unchanged, as it was received, and writes nothing when the line came from a failed memory read. An atomic that was sent DBIDResp always waits for its WrData, even when an error has already decided its answer, so that a late operand never meets a reused HTID.

Domain exit
~~~~~~~~~~~

A requester leaves the domain in four steps.

1. It writes back or evicts every E, M and O line it holds (rule 6) and then sends DomainExit as its last request. DomainExit needs a credit like any request. From the cycle after it is accepted on ``s_req``, the home returns no more request credits to the requester, not even for its requests still buffered, and DOM_EXIT bit r is set. Any later request from the requester, a second DomainExit included, is dropped and logged as REQ_OFFLINE and returns no credit.
2. The home walks every set of the snoop filter alongside normal traffic. Each line that shows the requester's bit gets a recall, a transaction with an HTID from the recall or shared pool. The recall sends SnpCleanInv to the requester alone, with its answer to the home, writes any dirty data to memory as a full line, and then removes the requester's bit from the entry, and the ownership if the requester was the owner. The other holders keep their copies. A recall of a line with a transaction in progress is ordered directly behind that transaction and ahead of any request waiting for the line, as for a busy victim, and it sends no snoop when the line no longer shows the requester's bit by its turn. The walk waits for a free tracker rather than skip a line.
3. A pass that finds a line is followed by another pass, and so is a pass during which a snoop filter write left the requester's bit set in an entry. The exit ends when a pass finds no line, every request that the requester sent before DomainExit has ended, and every recall of the walk has ended.
4. The home then stops snooping the requester, broadcasts included, and waits until every transaction that was in progress at that moment has ended, so that no transaction still names the requester as a snoop target. It then lowers ``dom_ack[r]`` and clears DOM_EXIT bit r in the same cycle, and sends Comp for the DomainExit after that (state I, ``ack_cnt`` 0, ``err`` OK, the HTID of the tracker that took the DomainExit). The requester sends nothing in reply. It lowers ``dom_req`` and is offline until it enters again with an empty cache.

A requester that is offline when it sends DomainExit is refused like any other request from it (REQ_OFFLINE).

An atomic ends only when its HTID is released, which can be well after its completion, for example after the B of the run's memory write. Step 3 waits for that, as for any other request.

A wildcard way met by the walk may hide a line of the requester, so the walk recalls it by broadcast. It rebuilds the line from the way's stored tag and serves it like a request that meets an uncorrectable entry: SnpCleanInv to every online requester, the exiting one included, with acks to home, and any dirty data written to memory. The way stays a wildcard, and it does not count as a line found by the pass. When the double-bit error hit the tag itself, the rebuilt line is not the one the way held, and only rule 6 protects that line's data.

Exits run one at a time, in the order in which their DomainExit messages were accepted. A second exiting requester gets its DOM_EXIT bit and loses its credits at once, and its walk starts when the first exit has ended. The walk does not depend on WI_WAY_DISABLE, because it reads every way, and WI_SNOOP does not change the recalls of the walk, because they send no SnpInv. Forced broadcasts of other transactions still reach an exiting requester until step 4.

A pass reads the sets in order from set 0 and uses issue slots that no other op takes, and at least one slot in four while other ops wait. The first pass starts once every earlier request of the requester has left the request buffer. With no other traffic a pass takes about five cycles for every four sets, so an exit with nothing to recall takes one pass (about 5,200 cycles in the large build and 1,300 in the small one), and an exit that recalls lines takes at least two.

A reset during an exit ends it. The requester is offline after the reset and enters again as after any reset.

Ordering
--------

Where two requests or messages meet on one line or one resource, the table gives the outcome. Anything not listed there is free in order.

============================================================  =====================================================================================================================================
Case                                                          Outcome
============================================================  =====================================================================================================================================
same line from several requesters                             served in the order of arrival on s_req, whatever the QoS, requester or free trackers
different lines                                               order is free
WriteBack or Evict crossing a snoop                           the buffer answers as in the snoop table, and the WriteBack or Evict is served afterwards as the outcome table says (details below)
Upgrade crossing an invalidation                              the Upgrade is served after the invalidating transaction and finds R not in P, so it becomes a ReadUnique with data
recall and a new request naming the victim in the same cycle  served in either order (below), and the victim's holders lose no data
CompAck and a same-line request in the same cycle             the new request is served after the finished transaction, exactly once
memory accesses of one line                                   at most one AXI read or write of a line is in flight, so no ordering across IDs is needed
reads of different lines                                      may return in any order and with R beats of different IDs interleaved
request arbitration                                           highest QoS class first, oldest first within a class, promotion after QOS_AGE cycles
trackers                                                      a request takes a shared tracker, or its requester's reserved one when the shared pool is empty
atomics of one line                                           applied in the order of arrival on s_req like every request, each exactly once, each working on the value that the one before it left
DBIDResp of an atomic behind other requests of its line       sent at the atomic's first decision, before the earlier requests have finished, and the one exception to same-line order
operand of an atomic                                          may arrive at any time after the DBIDResp, and the atomic and every later request of its line wait for it
malformed atomic and the requests of its line                 order is free, because the malformed atomic is answered at its first decision and takes no place in the line's order
atomic from the recorded owner                                served by the owner row with X = R, and R's dirty data, if any, is the old line
completions of one run                                        may leave in any order among themselves, and their values follow the arrival order
atomic and a recall of its line                               the recall is ordered behind the member that holds the entry, which then writes memory, and never between members that pass the line
a stash and other requests                                    see the ordering of stashes in the cache stashing section
============================================================  =====================================================================================================================================

Same-line order means that every message the home sends for the later request comes after every message the earlier one waits for has arrived. Requests dropped at the port take no place in the order. An atomic's DBIDResp is the one message that leaves early, so that its operand is at the home by its turn. A requester that has its atomic's completion and then sends another request for the line sees the atomic's result, because that request is later in the line's order than the whole run. A recall of a line, for a victim or for the exit walk, is served after every transaction of that line that has started, and that includes a lone atomic that has started to execute. The recall's snoops and memory accesses therefore come only after the atomic has ended, which is after the B of its memory write.

A WriteBack from X that crosses a snoop to X is answered from the WriteBack buffer, and by the time the WriteBack is served the home no longer records X as owner, so it answers CompStale and writes nothing. A SnpFwdShared or SnpFwdUnique passes the dirty line to R (O or M). A SnpCleanInv or SnpCleanShared brings the dirty line to the home, which writes it to memory. A SnpInv reaches an owner only where its data is not needed (an Upgrade from a sharer with the same data, or a full-line WriteUnique). An Evict crossing a snoop is answered clean from the Evict buffer and then completed with Comp. Under rule 3 a buffer that has answered once answers later snoops without data. So a second snoop, such as an uncorrectable-entry broadcast after a forward, never brings stale dirty data to the home.

Requests for different lines are not ordered, so a request for a victim line and the miss that chooses that victim can be taken in either order, even when they arrive in the same cycle. If the request for the victim line is taken first, the line is busy when the miss looks for a way, so the miss picks another way or orders its recall behind that request. If it is taken later, it waits behind the recall and is served as a miss once the recall has ended. In both cases the holders of the victim lose no data and the snoop filter stays inclusive.

A CompAck and a new request for the same line in the same cycle never lose the new request. It either follows the finished transaction as its successor or starts as the line's next transaction.

The request port serves requesters through one buffer of four entries each. Among the oldest buffered requests of the requesters that may issue, the home picks the highest QoS class and the oldest request within it. A request that has waited QOS_AGE cycles counts as the highest class. A request becomes eligible only after every older buffered request for the same line has issued. Each requester owns one reserved tracker, and recalls own four, so a full shared pool can starve neither.

Cache stashing
--------------

The RTL implements this section. It takes StashOnceShared, StashOnceUnique and the stash fields on the request port, drops a stash for the reasons of section Dropped stashes, and otherwise sends the stash snoop, takes T's pull or decline, sends T its CompData and writes the final entry as the flows below give. It misses one of the latency targets below, which the verification page lists as a known issue.

A stash places a line straight into the cache of the requester that will use it next, the stash target T. The usual case is a cluster that writes a descriptor or a packet header with WriteUnique and names the cluster that will process it, so that the consumer's first read hits in its own L2 instead of missing to memory. A stash is a hint. The home may drop it and T may decline it, and in both cases the request that carried it completes as it would have without it.

Stash requests and messages
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request carries a stash in one of two ways. A WriteUniqueFull or WriteUniquePtl with ``stash_valid`` set asks the home to send the written line to T. StashOnceShared and StashOnceUnique are dataless requests that ask the home to bring the line into T's cache, in S or E for StashOnceShared and in E for StashOnceUnique. ``stash_tgt`` names T in both cases. A StashOnce always carries a stash, and the home ignores its ``stash_valid`` and its address bits 5:0. For every other opcode both stash fields must be 0, and the home ignores them.

The home offers the line to T with SnpStashUnique or SnpStashShared. It sends a stash snoop only to a T whose bit is clear or that has already answered the write's own snoop of the line, so T holds the line in I when the snoop arrives. T has answered once its SnpResp is in, and its SnpRespData beats may still follow the stash snoop. T declines with SnpResp (state I, no flags) or accepts with SnpRespPull, which carries a ``txn_id`` of T's choice. After a pull the home sends the line to T as CompData with that ``txn_id``, the stash's HTID, the granted state and ``ack_cnt`` 0, and T answers with CompAck as after a read. Requester rules 8 and 9 say when T may pull. A request counts as outstanding there from the cycle it is sent until the requester has the last message that the home owes it for that request. T answers every stash snoop without waiting for any request of its own, as rule 1 requires.

For example, requester 2 writes line L with a WriteUniqueFull naming requester 5, and no cache holds L. In its decision the home sends DBIDResp to 2 and SnpStashUnique to 5, and writes an entry with 5's bit. Requester 5 has no request for L and a free buffer, so it answers SnpRespPull with ``txn_id`` 0x31. Once both WrData beats and the pull are in, the home sends the line to 5 as CompData with ``txn_id`` 0x31 and state E, and writes it to memory. Requester 2 gets its Comp after the B, requester 5 sends CompAck, and the line ends with P = {5} and owner 5.

Flows
~~~~~

In the table a write stash is a WriteUniqueFull or WriteUniquePtl whose stash the home did not drop, and the write's own row is its row of the outcome table. The write's own snoops reach T when T's bit is set, when the line misses in a set that holds a wildcard (the broadcast of the uncorrectable entry section), or when FORCE_BCAST sends the write's SnpInv to every online requester. A WriteUniqueFull of a line with no entry sends no SnpInv, so FORCE_BCAST does not make it snoop T.

===============  =====================================  ==============================================================================================================================  =====  ========================  ===========================
Request          Directory                              Home sends                                                                                                                      Grant  Final entry after a pull  Final entry after a decline
===============  =====================================  ==============================================================================================================================  =====  ========================  ===========================
write stash      the write's own snoops do not reach T  the write's own row, SnpStashUnique to T in the decision, and for a WriteUniquePtl an AR in the decision                        E      P = {T}, owner T          no entry
write stash      the write's own snoops reach T         the write's own row, SnpStashUnique to T after T's answer to the write's snoop, and for a WriteUniquePtl an AR in the decision  E      P = {T}, owner T          no entry
StashOnceShared  no entry                               Comp, AR, SnpStashShared to T                                                                                                   E      P = {T}, owner T          no entry
StashOnceShared  sharers, T not in P                    Comp, AR, SnpStashShared to T                                                                                                   S      P + T, no owner           unchanged
StashOnceUnique  no entry, or sharers with T not in P   Comp, AR, SnpStashUnique to T, SnpInv to every requester in P (R included) with acks to home                                    E      P = {T}, owner T          no entry
StashOnce        owner, T in P, or a wildcard set       Comp, stash dropped                                                                                                             none   unchanged                 unchanged
===============  =====================================  ==============================================================================================================================  =====  ========================  ===========================

Every row that sends a stash snoop sends T the CompData after a pull. The Comp of a StashOnce leaves in its decision with state I and ``err`` OK, and R sends nothing more for it. A StashOnceUnique invalidates the sharers whatever T answers, so after a decline no cache holds the line, but a dropped StashOnceUnique sends no SnpInv.

In the decision the home sets T's bit in the line's entry, or in a new entry when the line has none. For a new entry it picks a way as for a read miss from T, with the victim choice, recall, busy ways and retries of the victim recall section, and it holds that way as a miss does. T's bit is set before T can have the line and is cleared only by the final entry write after T has answered, so the snoop filter stays inclusive. When the new entry must wait for a way, the stash snoop still leaves in the decision and only the CompData waits.

A StashOnce and a WriteUniquePtl with a stash read memory in their decision, and the read counts against N_RD like any other. A WriteUniqueFull with a stash reads nothing, because its WrData is the whole line. The grant is E for a write stash, because memory is written with the same line, and for StashOnceUnique. StashOnceShared grants E when the line had no entry and S otherwise.

The home sends the CompData to T once T has pulled, every snoop answer of the transaction (with its SnpRespData) is in, the line is whole in the data buffer and T's entry has been written. It does not wait for the B of the memory write. A beat of the CompData is poisoned when that beat of the line is, and ``err`` is DATA on both beats when either is poisoned.

Dropped stashes
~~~~~~~~~~~~~~~

The home drops a stash in its decision in the cases below. It then sends no stash snoop, sets no bit for T and reads no memory for the stash, and it serves the request by its own row as if it carried no stash, so a StashOnce gets its Comp and nothing else. The drop itself never sets ``err``. STASH_DROP counts every drop. A write stash whose line misses every good way of a set with a wildcard is decided, stash included, when it is served as a miss after the broadcast.

=========================================================  ============
Condition in the decision                                  Logged as
=========================================================  ============
T is the requester itself                                  not logged
T is not online, or its DomainExit has been accepted       not logged
T is at or above N_REQ                                     STASH_TARGET
STASH_CTRL.EN is 0                                         not logged
a StashOnce finds an owner, T's bit set or a wildcard set  not logged
a write stash in a set whose every way is a wildcard       not logged
=========================================================  ============

A target at or above N_REQ is logged even when another condition would also drop the stash. It can occur only in the small build, because ``stash_tgt`` is 4 bits wide and the large build has 16 requesters.

Partial write with a stash
~~~~~~~~~~~~~~~~~~~~~~~~~~

A WriteUniquePtl with a stash reads memory in its decision, so that T can get a whole line. Each byte of the line is taken from R's WrData where R's byte enable is set, otherwise from X's SnpRespData when the owner sends data, and otherwise from memory. The result is the same in any arrival order of WrData, SnpRespData and R beats. The memory write is the merged line with every strobe set, and T's CompData carries the same line. The write leaves only after the last R beat, because the home must know first whether the read failed, so the line still has at most one memory access in flight.

When the read fails (SLVERR or DECERR on either R beat), the memory write carries R's bytes and every beat that X returned, with WSTRB set on exactly those bytes, so memory ends as a WriteUniquePtl without a stash would leave it. A beat of T's CompData is poisoned when it needed the read, that is when some byte of it is written neither by R nor by X's data.

For example, X holds L in M, and R writes bytes 0 to 7 of L with a stash to T. X answers SnpCleanInv with its dirty line, and the read fails. The memory write is R's bytes over X's line with every strobe set, and T's CompData is not poisoned. Had X held L in E and answered without data, the write would carry beat 0 with WSTRB 0x000000FF and beat 1 with WSTRB 0, and both beats of T's CompData would be poisoned.

End of a stash
~~~~~~~~~~~~~~

A stash's transaction ends when everything that its request's own row waits for is in and, in addition, T has answered and, after a pull, the CompData has left and T's CompAck has arrived. That CompAck comes from T with the stash's HTID.

The final entry is written once T has answered (its CompAck after a pull, its SnpResp after a decline), the B of the transaction's memory write and the last R beat of its memory read are in where it has them, and T's entry has been written, after the recall where one was needed. This holds whether T pulled or declined, and the line's next request is served only after that write. The rule matters in two cases. T's CompAck can arrive long before the B, and serving the next request then could start its memory access beside the write. A declined stash that ended before its recall had written T's entry would leave the set holding the line in two ways.

The writer's own messages do not change. Its DBIDResp leaves in its decision, and its Comp leaves when the B and every answer to its own snoops are in. The Comp never waits for the stash snoop, T's answer, the CompData or the CompAck, and the writer's Comp and T's CompData may leave in either order.

From its decision until it ends, a stash's transaction names T as a snoop target, so step 4 of T's domain exit waits for it.

Errors of a stash
~~~~~~~~~~~~~~~~~

=====================================================  ====================================================================================================  ==============
Event                                                  Seen at the ports                                                                                     Log class
=====================================================  ====================================================================================================  ==============
AXI read error of a WriteUniquePtl with a stash        memory written with R's bytes and X's beats alone, T's CompData poisoned where it needed the read      AXI_READ
AXI read error of a StashOnce                          both beats of T's CompData poisoned                                                                   AXI_READ
AXI write error of a write stash                       Comp to the writer with err DATA, T keeps the line, memory's copy of the line undefined               AXI_WRITE
poisoned WrData of a write stash                       Comp to the writer with err DATA, memory written as sent, the same beats of T's CompData poisoned      not logged
poisoned SnpRespData beat of a write stash             memory written as received, the same beat of T's CompData poisoned                                    not logged
SnpRespPull to a snoop that is not a stash snoop       dropped, credit returned                                                                              UNEXPECTED_RSP
CompAck for a stash from a requester other than T      dropped, credit returned                                                                              UNEXPECTED_RSP
SnpResp with data to a stash snoop                     dropped, credit returned, the data beats dropped as UNEXPECTED_DAT                                    UNEXPECTED_RSP
CompAck from T before CompData was sent to T           dropped, credit returned                                                                              UNEXPECTED_RSP
=====================================================  ====================================================================================================  ==============

A failed read of a partial stash leaves ``err`` in the writer's Comp as it is, because the writer's bytes still reach memory. A write error is found only at the B, after T's CompData may have left, and the CompData is the same whether or not it leaves after the B. T keeps the line it was sent, and memory's copy of the line is undefined after the failed write, as after any failed write.

Ordering of stashes
~~~~~~~~~~~~~~~~~~~

A stash takes its place in the order of its line on arrival at ``s_req``, like any request. The table gives the outcome where a stash meets another request or event. Anything not listed is free in order, as the ordering section says.

===================================================================  =========================================================================================================================================================================
Case                                                                 Outcome
===================================================================  =========================================================================================================================================================================
a request of T for the line, any opcode, ahead of the stash          served first, and the stash is decided on the entry it leaves, so a StashOnce is dropped while T's bit is set and a write stash snoops T before it offers the line
a request of T for the line, any opcode, behind the stash            T declines under rule 8, because its request is outstanding, and the request is served after the stash has ended and sees the written line
a request that T wants to send between its pull and its CompAck      held back by T under rule 8 and then served after the stash
two stashes of one line                                              served in arrival order, the second decided on the first one's final entry (example below)
stashes of different lines, to one T or to several                   free in order, and T answers each one on its own
a stash behind a run of atomics                                      the member then holding the line takes case 2 of a run and writes memory, and the stash is served after the B
an atomic behind a stash                                             DBIDResp at its first decision as always, served after the stash has ended, and T is snooped as the owner when it pulled
a victim recall of the stash's line                                  ordered directly behind the stash, as for any line with a transaction in progress, so after a pull it recalls T's copy
a stash whose entry for T needs a victim recall                      the CompData and the final entry write both wait until T's entry is written
a walk recall of the stash's line                                    ordered directly behind the stash, as for any line with a transaction in progress
T's DomainExit accepted before the stash's decision                  the stash is dropped
T's DomainExit accepted after the stash's decision                   T declines under rule 9, or it had pulled and writes back or evicts the line after the CompAck and before its DomainExit, and the exit waits for the stash's transaction
the writer's Comp and T's CompData                                   free in order
a late answer from T                                                 delays the later requests of the stash's line only, never the writer's Comp or another line
a write to STASH_CTRL                                                applies to decisions in ops that issue after the write completes, and a stash already decided runs to its end
===================================================================  =========================================================================================================================================================================

For example, two StashOnceShared to a line that no cache holds name requester 3 and then requester 7. Requester 3 pulls and gets the line in E, so the second finds an owner and is dropped, and only 3 holds the line. Had 3 declined, the second would find no entry and offer the line to 7 in E.

Latency targets
~~~~~~~~~~~~~~~

These bounds are targets for the stashing RTL, under the conditions of the latency section. ``make figures`` measures them with the stash figure cases of the verification page, and the RTL misses the CompData bound (up to 10 cycles against 4) and meets the others.

- A WriteUniqueFull with a stash or a StashOnceShared on ``s_req`` in cycle t, for a line that no cache holds, drives its stash snoop on ``m_snp`` by cycle t + 6. This also holds when T's new entry needs a victim recall in a full set, because the stash snoop goes ahead of the recall's snoop, which leaves later.
- When T's entry needs no victim recall, the first beat of the CompData to T leaves by cycle t + 4, where t is the later of the SnpRespPull on ``s_rsp`` and the last beat of the line (WrData or SnpRespData on ``s_dat``, or R on the AXI port). Every other snoop answer of the transaction must be in by cycle t, and a data credit must be available.
- When the last of T's answer, the B and the last R beat arrives in cycle t and T's entry needed no recall, the next request of the line sends its first message by cycle t + 16.
- Under any traffic on ``s_rsp``, the finalize op of a stash enters the queue of ops waiting to issue at most one cycle after it falls due, and then issues like the finalize op of any other transaction, so answers of other lines never keep a stash's line closed.
- Four requesters send WriteUniqueFull with a stash to distinct lines, one request every 4 cycles in total, each naming another requester, and every target pulls at once, at the default memory latency. In the steady state the lines reach their targets at no less than 90% of the offered rate, both with a cold snoop filter and with full caches, where every stash recalls a victim. Every stashed line reaches its target once, with the written data.
- A target that answers late delays neither the writer's Comp nor any other line.
- The figures of the latency section do not change.

Memory
------

The home reads and writes whole lines, atomics included. A read is one AR with two R beats. A write is one AW with two W beats, and AW and W may come in either order. WSTRB is all ones except for a WriteUniquePtl written without owner data, where it carries R's byte enables (a beat without any written byte has WSTRB 0), and for a partial write with a stash whose memory read failed (see cache stashing). Memory may reorder reads across IDs, and the home may hold RREADY low while its data buffer is busy. BREADY may stay high. At most N_RD reads are in flight, counted from the AR handshake to the last R beat. Writes are bounded only by the trackers. EXOKAY counts as OKAY.

A line has at most one memory access in flight. A run of atomics keeps this rule because only its first member reads memory and only its last member writes it. A read is in flight from its AR handshake to its last R handshake and a write from its first AW or W handshake to its B handshake, both cycles included. The next access of the line therefore handshakes no earlier than the cycle after that last R or B, never in the same cycle. The latency section gives the bound from a B to the next request of the line.

Set index
---------

The snoop filter set of a line is formed from the whole line address L (42 bits), so every set and every bank is reachable whatever address bits the mesh fixes for the slice. The tag is L shifted right by SET_W, and it is stored whole. The set index is the low SET_W bits of L XOR every SET_W-bit chunk of the tag, the last chunk padded with zeros.

==================  ==========================================================
Build               Set index
==================  ==========================================================
large (SET_W = 12)  L[11:0] ^ L[23:12] ^ L[35:24] ^ {6'b0, L[41:36]}
small (SET_W = 10)  L[9:0] ^ L[19:10] ^ L[29:20] ^ L[39:30] ^ {8'b0, L[41:40]}
==================  ==========================================================

The bank is set bits 1:0 and the row within the bank is the rest of the set. For example, byte address 0x1234_5678_9AC0 has line address 0x48_D159_E26B and falls in set 0xF20 (bank 0) of the large build and set 0x025 (bank 1) of the small build. In the large build, line L and line L ^ (d << 12) ^ d share a set for any 12-bit d, which gives a test a simple way to fill one set.

Latency
-------

With no contention, a request on ``s_req`` in cycle t drives ``m_snp_valid`` or ``m_axi_arvalid`` in cycle t + 6 at the latest. "No contention" means that no other op uses the pipeline or the request's bank in that time, the snoop or AR queue is empty, a snoop credit is available and fewer than N_RD reads are in flight.

An atomic is bound by the same rule, so with no contention its first snoop or its AR leaves by cycle t + 6.

When the first transaction of a chain of same-line requests receives the last answer it waits for on ``s_rsp`` in cycle t (its CompAck, or the owner's SnpResp if that comes later), the home hands the line to the next request of the chain, and that request's first snoop or AR leaves by cycle t + 5. This is the handoff latency that bounds a hot line. It holds when all of the following are true:

* The answer is the head's last one, so any snoop data it waits for is already in, and the head is a read with a successor in its chain. Only a read expects a CompAck, so only a read hands off. Every other head wakes its successor when it closes.
* No handoff or finalize op of another chain is still waiting to issue ahead of this one.
* In cycle t no other op of the line's set is in the pipeline (S2 to S5), the set's bank has a free slot, and the exit walk does not take its reserved turn at the issue pick (one in four cycles while a walk is starved).
* For a snoop: in cycle t + 4, when the successor is decided, the snoop fan-out has no job in progress or queued and holds at least one snoop credit.
* For an AR: in cycle t + 4 no read waits to issue, the AR channel is not held by an earlier AR that ``m_axi_arready`` has not taken, and fewer than N_RD reads are in flight.

The budget is on the successor's first snoop or AR, whichever leaves first. A successor whose decision sends neither, such as a WriteBack or an Evict, is not bound by it. For example, a ReadUnique from requester 1 waits behind a ReadUnique from requester 0 that the home served from memory. Requester 0's CompAck arrives in cycle 100 while the pipeline is idle, the HANDOFF op issues in cycle 100 and decides for requester 1 in cycle 104, and the SnpFwdUnique to requester 0 leaves in cycle 105. Had the snoop fan-out still been sending another transaction's invalidations in cycle 104, the snoop would have left later and the budget would not apply.

A transaction whose last answer is the B of its memory write (a WriteBack, a WriteUnique, a clean request that wrote data, a recall, or the atomic that ends a run) does not hand off. It closes after the B, and any Comp it owes after the B leaves first. When that B is in cycle t, the next request of the line sends its first snoop or AR by cycle t + 16, or its DBIDResp by cycle t + 17, under the same conditions. For example, a ReadShared that waits behind a WriteBack sends its AR 10 cycles after the WriteBack's B, and one behind a WriteUniqueFull 16 cycles after it.

A transaction closes once it waits for nothing more: every answer it expects, its data, its memory read or write with the B, its last snoop filter write and every message it owes. Its tracker is freed in the cycle after the close, and a successor that the line was not handed to starts then. The home closes at most one transaction a cycle and takes them in turn, from the tracker above the one closed last. A transaction that can close is therefore closed within N_TRK cycles, not counting the cycles in which a recall start is held back, as described next.

A recall that finds no transaction of its line to wait behind starts at once. When it would start in the same cycle as the successor woken by a free, the successor goes first and the recall is held back. No transaction closes while a recall is held back. Such a stop begins with at most two cycles in which the successors of the two transactions closed just before it still start, and in each later cycle of the stop one held-back recall starts. A stop therefore lasts at most two cycles more than the number of recalls it holds back, and a transaction that can close in cycle t is closed by cycle t + N_TRK + 3W, where W is the number of recalls held back until then. For example, with 128 trackers, a transaction that can close while one recall is held back once is closed within 131 cycles.

A run of atomics on a hot line executes one atomic at least every 8 cycles once its first member has executed. At the ports, consecutive completions of the run leave at most 8 cycles apart, as long as every member's operand is in by the time the member before it executes, no outbound credit is missing and no other traffic uses the pipeline or the data buffer. For example, when each of the 16 requesters (4 in the small build) sends one AtomicLoad ADD to one line at the same time at the default memory latency, the old values returned are distinct and follow the arrival order, the line ends with the sum of the operands, and the run makes one AR and one AW.

Register map
------------

The registers sit in a 4 KiB APB window with 32-bit registers at word-aligned offsets. The C header ``sw/gha_regs.h`` gives every offset, field position and mask under the same names with the ``GHA_`` prefix. The debug unit has the upper half of the window (0x800 to 0xFFF) to itself.

Access types are RO (read only, writes ignored), RW, W1C (reads the bit, writing 1 clears it, writing 0 has no effect) and WO (write 1 to act, reads 0). Bits not listed read 0 and ignore writes. A field sized by a build parameter keeps only the bits that the build uses and the rest read 0, so the small build has a 3-bit way field, a 10-bit set field, an 8-bit way disable mask and a 2-bit requester field. Every register exists in both builds. Any offset not in the summary below is unmapped.

Every access takes one wait state. PREADY is low in the first cycle of the access phase and high in the second, for reads and writes alike, and it stays low while the block is in reset or in its reset sweep. Writes honour PSTRB, so a byte whose strobe is low keeps its value (a W1C or WO bit in that byte is not acted on). PPROT is ignored. An access to an unmapped offset completes with PSLVERR high, reads 0 and changes nothing. A write to a read-only register or field is ignored without an error. A write takes effect in the cycle after its access completes, and a read returns the value of the cycle in which the access phase began.

Summary
~~~~~~~

==============  ====================  ======  ==========  ====================================
Offset          Name                  Access  Reset       Contents
==============  ====================  ======  ==========  ====================================
0x000           ID                    RO      0x47484100  block identifier
0x004           VERSION               RO      0x00000100  major 1, minor 0
0x008           BUILD0                RO      build       requesters, ways, sets
0x00C           BUILD1                RO      build       trackers, reads in flight
0x040           ERR_STATUS            mixed   0           first-error valid, overflow
0x044           ERR_INFO              RO      0           class, requester, syndrome, way
0x048           ERR_SET               RO      0           set of the first error
0x04C           ERR_ADDR_LO           RO      0           line address bits 31:0
0x050           ERR_ADDR_HI           RO      0           line address bits 41:32
0x054           ERR_COUNT             RO      0           errors since the count was cleared
0x080           INT_STATUS            W1C     0           raw AND enable
0x084           INT_ENABLE            RW      0x00000005  interrupt enables
0x088           INT_RAW               RO      0           sticky interrupt sources
0x0C0           WI_WAY_DISABLE        RW      0           snoop filter way disable mask
0x0C4           WI_SNOOP              RW      0           force broadcast of invalidations
0x0C8           WI_THROTTLE           RW      0x00000400  request credit throttle
0x0CC           QOS_AGE               RW      0x00000040  age promotion limit
0x0D0           STASH_CTRL            RW      0x00000001  stash enable
0x100           SF_INJECT             RW      0           ECC error injection
0x140           DOM_ONLINE            RO      0           online requesters
0x144           DOM_EXIT              RO      0           requesters with an exit running
0x180           HWM_TRK               RO      0           tracker occupancy mark
0x184           HWM_RD                RO      0           reads in flight mark
0x188           HWM_SNPQ              RO      0           snoop queue mark
0x18C           HWM_EGRQ              RO      0           egress queue mark
0x190           HWM_CTRL              WO      0           clear the marks
0x1C0           EVC_CTRL              mixed   0           freeze and clear of the counters
0x200 + 16n     EVC_SEL(n)            RW      n           event of counter n (n = 0 to 15)
0x204 + 16n     EVC_LO(n)             RO      0           counter n bits 31:0
0x208 + 16n     EVC_HI(n)             RO      0           counter n bits 47:32
0x800           DBG_INFO              RO      0x08064800  debug unit sizes and latency
0x810 + 4k      DBG_LANE_SEL(k)       RW      0           probe group of lane k (k = 0 to 3)
0x820           DBG_TRIG_CTRL         RW      0           trigger engine arm
0x824           DBG_TRIG_STATUS       mixed   0           state, triggered, failed
0x828           DBG_TRIG_EVT          RW      0           the two events seen by the engine
0x840 + 16c     DBG_CNT_CFG(c)        RW      0           counter c mode and input (c = 0, 1)
0x844 + 16c     DBG_CNT_CMP(c)        RW      0           counter c compare value
0x848 + 16c     DBG_CNT_VAL(c)        RO      0           counter c value
0x880 + 16s+4b  DBG_BRANCH(s,b)       RW      0           branch b of state s
0x900 + 32m     DBG_CMP_ADDR_LO(m)    RW      0           comparator m line address 31:0
0x904 + 32m     DBG_CMP_ADDR_HI(m)    RW      0           comparator m line address 41:32
0x908 + 32m     DBG_CMP_MASK_LO(m)    RW      0           comparator m address mask 31:0
0x90C + 32m     DBG_CMP_MASK_HI(m)    RW      0           comparator m address mask 41:32
0x910 + 32m     DBG_CMP_CFG(m)        RW      0           comparator m opcode, requester, lane
0x980           DBG_TRACE_CTRL        RW      0           trace mode, lane, qualifier
0x984           DBG_TRACE_POST        RW      0           post-trigger count
0x988           DBG_TRACE_CMD         WO      0           start and stop
0x98C           DBG_TRACE_STATUS      RO      0           running, triggered, done, pointer
0x990           DBG_TRACE_RD_PTR      RW      0           entry shown in the read window
0x9A0 + 4w      DBG_TRACE_RD_DATA(w)  RO      0           entry bits 32w+31:32w (w = 0 to 3)
==============  ====================  ======  ==========  ====================================

Identification
~~~~~~~~~~~~~~

ID reads 0x47484100, which is ASCII ``GHA`` in bits 31:8. VERSION holds the major number in bits 15:8 and the minor number in bits 7:0.

========  =====  =======  ============================================
Register  Bits   Field    Value
========  =====  =======  ============================================
BUILD0    4:0    N_REQ    requesters (16 large, 4 small)
BUILD0    12:8   SF_WAYS  snoop filter ways (16 large, 8 small)
BUILD0    28:16  SF_SETS  snoop filter sets (4,096 large, 1,024 small)
BUILD1    7:0    N_TRK    trackers (128 large, 32 small)
BUILD1    15:8   N_RD     memory reads in flight (96 large, 24 small)
========  =====  =======  ============================================

Error log
~~~~~~~~~

Every error event increments ERR_COUNT, which saturates at 0xFFFFFFFF. The first event after the log is cleared is captured in ERR_INFO, ERR_SET and ERR_ADDR_LO/HI and sets VALID. Every event that is not captured sets OVERFLOW and changes no captured field. When several events arrive in one cycle, each of them is counted, one of them is captured if the log is open, and which one is not specified.

An error event happens in the cycle after the one in which the error is found. An error of a port is found in the cycle of its flit or handshake: the request for REQ_OFFLINE and REQ_CREDIT, the response or data beat for UNEXPECTED_RSP and UNEXPECTED_DAT, the R beat for AXI_READ and the B for AXI_WRITE. A snoop filter error is found at the S4 of the op that reads the way, and ILLEGAL_OPCODE, READ_FROM_OWNER, ATOMIC_MALFORMED and STASH_TARGET at the S5 of the request's decision. For example, an unexpected SnpResp on ``s_rsp`` in cycle t and an unexpected data beat on ``s_dat`` in the same cycle are two error events of cycle t + 1. ERR_COUNT adds 2, the ERROR event counts that cycle once, and ``irq`` rises by cycle t + 5 when PROTOCOL_ERROR is enabled. An AXI_READ error on both R beats of a read is two events in two cycles.

===========  =====  =========  ======  ========================================================================================================
Register     Bits   Field      Access  Meaning
===========  =====  =========  ======  ========================================================================================================
ERR_STATUS   0      VALID      W1C     a first error is captured, and clearing it zeroes ERR_INFO, ERR_SET and ERR_ADDR_LO/HI and opens the log
ERR_STATUS   1      OVERFLOW   W1C     an error arrived after the captured one
ERR_STATUS   8      COUNT_CLR  WO      zero ERR_COUNT
ERR_INFO     3:0    CLASS      RO      error class (table below)
ERR_INFO     7:4    REQ        RO      requester
ERR_INFO     14:8   SYNDROME   RO      SECDED syndrome of the way in error
ERR_INFO     19:16  WAY        RO      snoop filter way
ERR_SET      11:0   SET        RO      snoop filter set
ERR_ADDR_LO  31:0   LINE       RO      line address (byte address bits 47:6) bits 31:0
ERR_ADDR_HI  9:0    LINE       RO      line address bits 41:32
ERR_COUNT    31:0   COUNT      RO      error events counted
===========  =====  =========  ======  ========================================================================================================

A field that does not apply to a class is captured as 0. The requester of a memory access made for a victim recall is captured as 0, and that of a walk recall is the exiting requester. For STASH_TARGET, REQ is the requester that sent the stash, and the target it named is not captured.

=====  ================  ========================================================  ====================================
Class  Name              Event                                                     Fields captured
=====  ================  ========================================================  ====================================
0x1    SF_CORRECTED      single-bit error in a way read by an op                   SET, WAY, SYNDROME
0x2    SF_UNCORRECTABLE  double-bit error in a way read by an op                   SET, WAY, SYNDROME
0x3    AXI_READ          R beat with SLVERR or DECERR                              REQ, LINE
0x4    AXI_WRITE         B with SLVERR or DECERR                                   REQ, LINE
0x5    REQ_OFFLINE       request from a requester not online or after DomainExit   REQ, LINE
0x6    REQ_CREDIT        request from an online requester holding no credit        REQ, LINE
0x7    ILLEGAL_OPCODE    request opcode 0x10 to 0x1F                               REQ, LINE
0x8    READ_FROM_OWNER   ReadShared or ReadUnique from the recorded owner          REQ, LINE
0x9    UNEXPECTED_RSP    response that no tracker expects                          REQ (the source), LINE not specified
0xA    UNEXPECTED_DAT    data beat that no tracker expects                         REQ (the source), LINE not specified
0xB    ATOMIC_MALFORMED  atomic with a bad size, alignment or operation            REQ, LINE
0xC    STASH_TARGET      stash naming a target at or above N_REQ                   REQ, LINE
=====  ================  ========================================================  ====================================

An op that finds errors in two ways of one row reports one of them. A wildcard way can be reported again by later ops that read its set, so a test checks that at least one SF_UNCORRECTABLE event was counted rather than an exact number.

Interrupts
~~~~~~~~~~

A source sets its INT_RAW bit whether or not it is enabled. INT_STATUS reads INT_RAW AND INT_ENABLE, and writing 1 to an INT_STATUS bit clears that INT_RAW bit, enabled or not. The ``irq`` output is the OR of the INT_STATUS bits. It rises within 4 cycles of the event (for an error, the cycle of the error event given in the error log section) and falls within 4 cycles after the APB write that clears the last enabled bit completes. All three registers use the bit layout below.

===  ================  ==============================================
Bit  Name              Set by
===  ================  ==============================================
0    SF_UNCORRECTABLE  an error event of class 0x2
1    SF_CORRECTED      an error event of class 0x1
2    AXI_ERROR         an error event of class 0x3 or 0x4
3    PROTOCOL_ERROR    an error event of class 0x5 to 0xC
4    TRIGGER           a taken trigger branch with the TRIGGER action
5    CHECKER_FAIL      a taken trigger branch with the FAIL action
6    TRACE_DONE        the trace buffer stopping, for any reason
7    INJECT_DONE       an armed ECC injection being applied
8    ERR_OVERFLOW      ERR_STATUS.OVERFLOW being set
===  ================  ==============================================

What-if overrides
~~~~~~~~~~~~~~~~~

The overrides can change while traffic flows. A change applies to ops that issue after the APB write completes, and ops already in the pipeline finish with the old setting.

==============  ====  ===========  =====  ===============================================================================================
Register        Bits  Field        Reset  Meaning
==============  ====  ===========  =====  ===============================================================================================
WI_WAY_DISABLE  15:0  MASK         0      a set bit keeps new lines out of that way, and lines already there stay until they leave
WI_SNOOP        0     FORCE_BCAST  0      broadcast every SnpInv (below)
WI_THROTTLE     0     EN           0      throttle on
WI_THROTTLE     7:4   REQ          0      requester to throttle
WI_THROTTLE     10:8  LIMIT        4      at most LIMIT request credits outstanding (0 to 4, larger values act as 4)
QOS_AGE         7:0   LIMIT        64     cycles a buffered request waits before it is raised to the top QoS class, 0 turns promotion off
==============  ====  ===========  =====  ===============================================================================================

A disabled way is still looked up, so a line in it is found and served as usual. When every good way of a set is disabled, the mask is ignored for that set. With FORCE_BCAST set, every transaction whose row of the outcome table sends SnpInv, and every victim recall, sends it to every online requester except the requester of a ReadUnique or Upgrade and the owner that gets a forwarding or cleaning snoop. This holds for such a row whenever the line has an entry, even when the row's own SnpInv targets are none, and a line with no entry gets no SnpInv from it. The requester of a WriteUnique, CleanInvalid or atomic is snooped whether its bit is set or not. ``ack_cnt`` counts every SnpInv sent with acks to the requester, and each online requester that does not hold the line answers from state I. The throttle counts the credits that the requester holds plus its buffered requests. It withholds credit returns while that count is at LIMIT and never takes back a credit already returned, so lowering LIMIT takes effect as the requester spends its credits. Raising LIMIT, or clearing EN, returns the withheld credits at once. Writing another requester into REQ releases the first one's withheld credits at once, as clearing EN does, and the new one keeps the credits it holds. The home pulses ``s_req_crd_rtn[r]`` once a cycle, starting within 4 cycles after the write completes, until the count reaches the new limit (four with the throttle off). For example, a requester that has spent every credit under a LIMIT of 0 gets three pulses in a row when LIMIT is raised to 3. A throttled requester that enters the domain gets LIMIT credits rather than four.

Stash control
~~~~~~~~~~~~~

==========  ====  =====  =====  ===================================================================
Register    Bits  Field  Reset  Meaning
==========  ====  =====  =====  ===================================================================
STASH_CTRL  0     EN     1      stashes are served, and 0 makes the home drop every stash it decides
==========  ====  =====  =====  ===================================================================

A change applies, as for the overrides, to the decisions of ops that issue after the APB write completes, and a stash decided before the change runs to its end. The request that carried a dropped stash is served as if it had none.

ECC error injection
~~~~~~~~~~~~~~~~~~~

=========  =====  ======  ======  ======================================================================
Register   Bits   Field   Access  Meaning
=========  =====  ======  ======  ======================================================================
SF_INJECT  0      ARM     RW      inject at the next row write of SET, cleared by the hardware when done
SF_INJECT  1      DOUBLE  RW      0 inverts stored data bit 0 of the way, 1 inverts bits 0 and 1
SF_INJECT  7:4    WAY     RW      way to corrupt
SF_INJECT  27:16  SET     RW      set to corrupt
=========  =====  ======  ======  ======================================================================

The inversion is applied to the next write of row SET by an op (the reset sweep never injects). The check bits are those of the entry as written, and data bit 0 is the way's valid bit and bit 1 the lowest tag bit (see the snoop filter row in the microarchitecture description). An op that reads the way then reports syndrome 0x07 for a single-bit error and 0x0C for a double-bit error in ERR_INFO.SYNDROME. In the cycle after that write ARM reads 0 and INT_RAW.INJECT_DONE is set. Writing ARM as 0 cancels an armed injection. The next op that reads the set finds the error. A single-bit error is corrected and logged as class 0x1, and the corrected row goes back at that op's write. A double-bit error turns the way into a wildcard (see the section on the uncorrectable entry).

Domain state
~~~~~~~~~~~~

DOM_ONLINE bits 15:0 mirror ``dom_ack``. DOM_EXIT bit r is set from the cycle after requester r's DomainExit is accepted until the cycle in which ``dom_ack[r]`` falls.

High-water marks
~~~~~~~~~~~~~~~~

Each mark holds in bits 15:0 the highest level seen since reset or since the last clear. Writing 1 to HWM_CTRL bit 0 sets all four marks to 0, and they follow the level again from the next cycle.

========  =========================================================================
Register  Level
========  =========================================================================
HWM_TRK   allocated trackers, recall trackers included
HWM_RD    AXI reads whose AR has been sent and whose last R beat has not been taken
HWM_SNPQ  snoop flits decided and not yet sent, saturating at 2 x N_TRK - 1
HWM_EGRQ  response and data messages in the egress queues, not a Comp or CompData still held by its tracker
========  =========================================================================

Event counters
~~~~~~~~~~~~~~

Counter n adds one in every cycle in which the event chosen by EVC_SEL(n) bits 4:0 occurs, and wraps to 0 after 2^48 - 1. EVC_SEL values 30 and 31 count nothing. EVC_CTRL bit 0 (FREEZE, RW) stops every counter, and bit 1 (CLEAR, WO) zeroes all sixteen in the cycle after the write, frozen or not. EVC_HI returns the live upper bits, so software freezes the counters, or reads high, low and high again, to get a consistent 48-bit value.

A counter adds each event in the cycle after the event, so a CLEAR whose access completes in cycle c leaves the counters holding every event from cycle c on. An event in the cycle of the clear counts, and so does one in cycle c itself. A FREEZE that completes in cycle c keeps the events up to cycle c - 1. The trigger engine sees every event in the cycle in which it happens (see the trigger engine section), and the counters count it in the same way whatever the event. ERROR is the one event that comes a cycle after the port flit that causes it, because an error event happens in the cycle after the error is found.

SF_VICTIM counts once for each miss that reserves a victim's way, in the S4 cycle of the lookup that reserves it. A miss that finds every way reserved and waits for a retry counts it only in the lookup that finally reserves a way, and the fill op that writes the miss's entry counts nothing. A miss that takes a free way is not counted.

=====  =================  ========================================================
Event  Name               Counted in a cycle with
=====  =================  ========================================================
0      CYCLE              every cycle after reset, the reset sweep included
1      REQ_ACCEPT         a request flit accepted on ``s_req`` (not dropped)
2      OP_ISSUE           an op issued into the pipeline
3      SF_HIT             a lookup that finds its line in a good way
4      SF_MISS            a lookup that finds no good way holding its line
5      SF_VICTIM          a victim way reserved for a miss (below)
6      RECALL             a victim recall or a walk recall started
7      CHAIN_APPEND       a request appended to a same-line chain
8      HANDOFF            a handoff op issued
9      SNP_SENT           a flit on ``m_snp``
10     SNP_RESP           a SnpResp taken on ``s_rsp``
11     FWD                a SnpFwdShared or SnpFwdUnique flit on ``m_snp``
12     AXI_AR             an AR handshake
13     AXI_R_BEAT         an R handshake
14     AXI_AW             an AW handshake
15     AXI_B              a B handshake
16     RSP_SENT           a flit on ``m_rsp``
17     DAT_SENT           a beat on ``m_dat``
18     COMP_STALE         a CompStale flit on ``m_rsp``
19     ECC_CORRECTED      an op that finds a single-bit error
20     ECC_UNCORRECTABLE  an op that finds a double-bit error
21     ERROR              at least one error event
22     BANK_BLOCK         an op held back by its bank slot or set interlock
23     TRK_FULL           no free shared tracker
24     ATOMIC_EXEC        a well-formed atomic executed (below)
25     LINE_PASS          a line passed from an atomic to the next one
26     STASH_SNP          a SnpStashUnique or SnpStashShared flit on ``m_snp``
27     STASH_PULL         a SnpRespPull taken on ``s_rsp``
28     STASH_DECLINE      a SnpResp taken on ``s_rsp`` that answers a stash snoop
29     STASH_DROP         a stash dropped by the home at its decision
=====  =================  ========================================================

Events 2 to 8, 22 to 25 and 29 are internal and can only be bounded by a testbench, for example SF_HIT plus SF_MISS never exceeds OP_ISSUE.

ATOMIC_EXEC counts every well-formed atomic once, when its new value is computed or left unchanged by an error. A malformed atomic never executes. LINE_PASS counts one for each member that takes a passed line. Both happen after the last message that the atomic waits for has arrived and before its completion leaves (for LINE_PASS, the completion of the member that takes the line). Every executed atomic has either read memory or taken a passed line, so in a test where only atomics use a line, the AR handshakes for that line plus the LINE_PASS count equal the ATOMIC_EXEC count.

SNP_SENT counts the stash snoops too, and SNP_RESP counts a decline but not a SnpRespPull. STASH_DROP counts every dropped stash once, whatever the reason, in the S5 cycle of its decision. Once every stash has ended, STASH_PULL plus STASH_DECLINE equals STASH_SNP, and STASH_SNP plus STASH_DROP equals the number of accepted requests that carried a stash (every StashOnce and every WriteUnique with ``stash_valid`` set).

Debug unit
~~~~~~~~~~

The debug unit watches the ports and the pipeline in every cycle and never acts on them. Probe lanes carry what it sees, comparators and a trigger engine look for a pattern in it, and a trace buffer records it. Arming the trigger engine or running the trace changes nothing on a functional port, so a run with both armed is cycle-identical on every port to the same run without, APB aside (and ``irq`` when a debug interrupt is enabled).

The unit works on samples. The sample of cycle t holds what was at the ports and in the pipeline in cycle t, and every sample carries that cycle as its time. The unit needs some cycles to handle a sample, and the timing rules below are given in samples so that a testbench can predict every result from its own log of the ports. An offset in 0x800 to 0xFFF that is not in the register summary is unmapped like any other.

Probe lanes
^^^^^^^^^^^

Four lanes of 64 bits each carry one probe group, chosen by DBG_LANE_SEL(k) bits 3:0. Every group uses the same lane header, so a comparator or the trace reads any lane alike. A field that a group does not carry is 0, and a lane whose VALID bit is 0 reads 0 in every bit.

=====  ======  ===================================================================================
Bits   Field   Contents
=====  ======  ===================================================================================
0      VALID   a message, handshake or op is present in this sample
4:1    OPCODE  opcode of the message, zero-extended (bits 3:0 of a request opcode), or the op type
8:5    NODE    requester of a request or op, target of an outbound flit, source of an inbound flit
15:9   HTID    home transaction id (tracker index), or the AXI ID
57:16  LINE    line address
63:58  EXTRA   group-specific bits (table below)
=====  ======  ===================================================================================

=====  ===========  ============================================  ====================================================================================
Group  Name         VALID when                                    EXTRA and notes
=====  ===========  ============================================  ====================================================================================
0      OFF          never                                         lane reads 0
1      REQ_IN       ``s_req_valid``                               59:58 QoS, 60 opcode bit 4, 61 stash_valid, HTID bits 3:0 stash_tgt and 6:4 zero
2      SNP_OUT      ``m_snp_valid``                               58 ack_to_req, 62:59 forward target
3      RSP_IN       ``s_rsp_valid``                               60:58 state, 61 with_data, 62 pass_dirty, 63 from_buf, LINE 0
4      RSP_OUT      ``m_rsp_valid``                               60:58 state, 61 fwd, 63:62 err, LINE 0
5      DAT_IN       ``s_dat_valid``                               58 beat, 59 poison, LINE 0
6      DAT_OUT      ``m_dat_valid``                               58 beat, 59 poison, 62:60 state, LINE 0
7      AXI_AR       AR handshake                                  OPCODE and NODE 0
8      AXI_R        R handshake                                   59:58 RRESP, 60 RLAST, LINE 0
9      AXI_AW       AW handshake                                  OPCODE and NODE 0
10     AXI_B        B handshake                                   59:58 BRESP, LINE 0
11     PIPE_ISSUE   an op issuing at S1                           OPCODE is the op type, NODE the requester of a new request and 0 for other ops,
                                                                  HTID the op's tracker and 0 for a new request
12     PIPE_DECIDE  an op at S5 that makes a decision             OPCODE, NODE and HTID are the request opcode, requester and tracker of the
                                                                  transaction decided (the successor's for a HANDOFF op),
                                                                  58 hit, 59 snoops sent, 60 memory read
13     TRK_ALLOC    a request tracker allocated                   OPCODE is the request opcode, 58 chained
14     TRK_FREE     a tracker freed                               OPCODE is the request opcode, 58 recall, LINE 0
15     SF_LOOKUP    an op with the result of its S4 lookup        OPCODE is the op type, NODE the requester of the op's tracker, HTID that tracker,
                                                                  58 hit, 62:59 way, 63 ECC error found
=====  ===========  ============================================  ====================================================================================

For the port groups (1 to 10) the sample is the cycle in which the flit or handshake was on the port. The internal groups are sampled at these points of the pipeline (see the pipeline stages of the microarchitecture description):

- PIPE_ISSUE in the op's S1 cycle. The op types are NEW 0, WAKE 1, HANDOFF 2, FINAL 3, RECALL 4, FILL 5 and RETRY 6.
- PIPE_DECIDE in the op's S5 cycle, for NEW, WAKE, HANDOFF, RECALL and RETRY ops. A NEW op that was appended to a chain at S3 does not reach S5.
- TRK_ALLOC in the S3 cycle of the NEW op that took the tracker at S2, when its chain append is decided. Recall trackers are not shown (the RECALL event marks them).
- An atomic that takes a passed line issues no op, so it has no PIPE_ISSUE, PIPE_DECIDE or SF_LOOKUP sample. The DBIDResp of an atomic that was appended to a chain is no decision and has no PIPE_DECIDE sample either.
- TRK_FREE in the cycle in which the tracker is freed, one cycle after it closes. A recall's tracker shows OPCODE 0x8 (CleanInvalid), NODE 0 and bit 58 set. The line is not carried, and for a request the TRK_ALLOC sample with the same HTID gives it.
- SF_LOOKUP in the op's S5 cycle, so it shares its sample with the op's PIPE_DECIDE. The way is the hit way on a hit, the way chosen for a miss, or 0 when none was chosen. Bit 63 is set when the op found a correctable or an uncorrectable error in its set.
- A stash target shows as NODE in the SNP_OUT sample of its stash snoop, in the RSP_IN sample of its answer and in the DAT_OUT samples of its CompData, so a comparator can look for it there. REQ_IN carries it in the HTID field as the port gives it.

Comparators
^^^^^^^^^^^

Comparator m looks at the lane chosen by DBG_CMP_CFG(m) bits 17:16. It matches a sample when the lane's VALID bit is set and the line address, opcode and node agree with the programmed values in every bit where the corresponding mask bit is 1. The reset masks are 0, so a comparator at reset matches every valid sample of lane 0.

The opcode compared is the lane's 4-bit OPCODE field, so a request is matched on bits 3:0 of its opcode. An illegal request opcode such as 0x1E therefore matches a comparator set for 0xE (StashOnceShared), and REQ_IN bit 60 tells the two apart in a trace. No comparator looks at the HTID field, so a stash target is found on the NODE of the SNP_OUT, RSP_IN or DAT_OUT lane rather than on REQ_IN.

===============  =====  ========  =======================
Register         Bits   Field     Meaning
===============  =====  ========  =======================
DBG_CMP_ADDR_LO  31:0   LINE      line address bits 31:0
DBG_CMP_ADDR_HI  9:0    LINE      line address bits 41:32
DBG_CMP_MASK_LO  31:0   MASK      address mask bits 31:0
DBG_CMP_MASK_HI  9:0    MASK      address mask bits 41:32
DBG_CMP_CFG      3:0    OPCODE    opcode to match
DBG_CMP_CFG      7:4    OP_MASK   opcode mask
DBG_CMP_CFG      11:8   REQ       node to match
DBG_CMP_CFG      15:12  REQ_MASK  node mask
DBG_CMP_CFG      17:16  LANE      lane compared
===============  =====  ========  =======================

Trigger engine
^^^^^^^^^^^^^^

The engine sees eight inputs in every sample: the four comparator matches (bits 0 to 3), the hits of counters 0 and 1 (bits 4 and 5), and the two events chosen by DBG_TRIG_EVT (bits 6 and 7, event numbers as for the event counters, and 30 and 31 never occur). An event is seen in the sample of the cycle in which it happens, so an event and a port flit of the same cycle are seen in one sample. A port event (REQ_ACCEPT, SNP_SENT, SNP_RESP, FWD, the AXI events, RSP_SENT, DAT_SENT, COMP_STALE, STASH_SNP, STASH_PULL and STASH_DECLINE) happens in the cycle of its flit or handshake. OP_ISSUE, HANDOFF and BANK_BLOCK happen in the op's S1 cycle, CHAIN_APPEND at S3, SF_HIT, SF_MISS, SF_VICTIM, ECC_CORRECTED and ECC_UNCORRECTABLE at S4, and RECALL and STASH_DROP at S5. ERROR happens in the cycle of the error event (see the error log section), TRK_FULL in every cycle in which no shared tracker is free, and CYCLE in every sample. ATOMIC_EXEC and LINE_PASS happen in data buffer cycles that the event counter section bounds. The decision-side events therefore share the samples of the probe groups of their stage with no offset. A HANDOFF is seen in the sample of the handoff op's PIPE_ISSUE, which is the cycle of the answer that started it, a CHAIN_APPEND in that of the chained TRK_ALLOC, and a RECALL in the PIPE_DECIDE sample of the op that starts it. Only ERROR falls one sample after the flit, lookup or decision that found it.

While DBG_TRIG_CTRL.ARM is 0 the engine stays in state 0 with both counters at 0 and takes no action. Once armed, it evaluates in each sample the four branches of its current state in order, branch 0 first, and takes the first one that is enabled and whose condition holds. The condition is the AND, over every input i whose MASK bit is 1, of input i XOR INVERT bit i, so a branch with MASK 0 always holds. A taken branch moves to NEXT and performs its actions. When no branch is taken, the state and the counters hold.

===============  =====  =========  ====================================================
Register         Bits   Field      Meaning
===============  =====  =========  ====================================================
DBG_TRIG_CTRL    0      ARM        run the engine
DBG_TRIG_STATUS  2:0    STATE      current state (RO)
DBG_TRIG_STATUS  8      TRIGGERED  a TRIGGER action was taken (W1C)
DBG_TRIG_STATUS  9      FAILED     a FAIL action was taken (W1C)
DBG_TRIG_EVT     4:0    EVT0       event seen as input 6
DBG_TRIG_EVT     12:8   EVT1       event seen as input 7
DBG_BRANCH       7:0    MASK       inputs that take part in the condition
DBG_BRANCH       15:8   INVERT     inputs that must be 0 rather than 1
DBG_BRANCH       18:16  NEXT       next state
DBG_BRANCH       20:19  CNT_RST    reset counter 0 (bit 19) or 1 (bit 20)
DBG_BRANCH       22:21  CNT_EN     let counter 0 (bit 21) or 1 (bit 22) count
DBG_BRANCH       23     TRIGGER    trigger the trace and set TRIGGERED
DBG_BRANCH       24     FAIL       checker fail, set FAILED
DBG_BRANCH       31     EN         branch enabled
DBG_CNT_CFG      0      MODE       0 counts cycles, 1 counts samples with INPUT set
DBG_CNT_CFG      6:4    INPUT      input counted in mode 1
DBG_CNT_CMP      31:0   COMPARE    the counter hits while its value is at least COMPARE
DBG_CNT_VAL      31:0   VALUE      counter value (RO)
===============  =====  =========  ====================================================

A counter is reset to 0 when the taken branch has its CNT_RST bit. Otherwise it adds one when the taken branch has its CNT_EN bit and, in mode 1, its input is set. It saturates at 0xFFFFFFFF. The hit inputs are computed from the counter values before the sample's update.

The engine handles the sample of cycle t in cycle t + 4. STATE, the counter values, TRIGGERED and FAILED show its result from cycle t + 5, and a TRIGGER or FAIL action sets its INT_RAW bit in cycle t + 6. A write of ARM whose access completes in cycle c applies from the sample of cycle c + 1, so the first sample that an armed engine sees is c + 1, and the engine is back in state 0 with cleared counters from cycle c + 6 after a write of 0. The other debug registers apply from cycle c + 1 to the samples that the unit is handling then, which can be up to 4 cycles older than the write. Program the lanes, comparators, branches and counters while the engine is disarmed and no capture runs, and the results are exact.

As an example, the following program finds an Event1 followed by the fifth Event2 within ten cycles. Counter 0 counts cycles with compare value 9 and counter 1 counts input 7 with compare value 4. EVT0 selects Event1 and EVT1 selects Event2.

=====  ======  ===================  ====  ==============================
State  Branch  Condition            Next  Actions
=====  ======  ===================  ====  ==============================
0      0       input 6              1     reset both counters
1      0       input 7 and input 5  0     TRIGGER
1      1       input 4              0     none (window missed)
1      2       always               1     count enable for both counters
=====  ======  ===================  ====  ==============================

Event1 in cycle t enters state 1 at t + 1. In cycle t + k counter 0 holds k - 1, so branch 1 ends the window after cycle t + 10, and branch 0 fires on an Event2 in cycles t + 1 to t + 10 that follows four others in that window. Used as a checker, branch 0 of state 1 carries no action and branch 1 carries FAIL. Here "in cycle t + k" means in the sample of that cycle.

Trace buffer
^^^^^^^^^^^^

The trace buffer holds 2,048 entries of 128 bits. A capture takes the samples of a run of cycles, and while RUNNING it stores a sample when DBG_TRACE_CTRL.QUAL is 0, or when some lane k with QUAL bit k set has its VALID bit set. The sample that fires the trigger is stored whatever the qualifier, and only the first TRIGGER action of a capture counts as its trigger. Entry bit 99 is set only in the entry of that sample, and a TRIGGER action while no capture runs does nothing to the trace.

=================  =====  =========  ======  ===========================================================
Register           Bits   Field      Access  Meaning
=================  =====  =========  ======  ===========================================================
DBG_TRACE_CTRL     0      MODE       RW      0 stops when full, 1 runs circular
DBG_TRACE_CTRL     2:1    LANE       RW      lane stored in entry bits 63:0
DBG_TRACE_CTRL     7:4    QUAL       RW      lanes whose VALID qualifies a sample, 0 stores every sample
DBG_TRACE_POST     10:0   COUNT      RW      samples stored after the trigger sample in circular mode
DBG_TRACE_CMD      0      START      WO      start a capture
DBG_TRACE_CMD      1      STOP       WO      stop the capture
DBG_TRACE_STATUS   0      RUNNING    RO      capture running
DBG_TRACE_STATUS   1      TRIGGERED  RO      the trigger sample has been stored
DBG_TRACE_STATUS   2      DONE       RO      capture stopped
DBG_TRACE_STATUS   3      WRAPPED    RO      the write pointer has wrapped
DBG_TRACE_STATUS   26:16  WR_PTR     RO      entry that the next sample will use
DBG_TRACE_RD_PTR   10:0   PTR        RW      entry shown in the read window
DBG_TRACE_RD_DATA  31:0   DATA       RO      entry PTR, word w holds bits 32w + 31 to 32w
=================  =====  =========  ======  ===========================================================

A write of START whose access completes in cycle c sets RUNNING and clears WR_PTR, WRAPPED, TRIGGERED and DONE from cycle c + 1, and the first sample that the capture can take is that of cycle c + 1. A START while a capture runs abandons it and starts afresh. A write of STOP in cycle c ends the capture after the sample of cycle c. STOP while no capture runs does nothing, and a write with both bits set acts as START alone. WR_PTR, WRAPPED and TRIGGERED show the storing of the sample of cycle t from cycle t + 6.

In stop-when-full mode the capture ends once 2,048 entries are stored (WR_PTR is then 0 and WRAPPED is set), and a trigger only marks its entry. In circular mode the capture ends after COUNT further samples are stored after the trigger sample. With COUNT = 0 the trigger sample is the last entry. In both modes the oldest entry is WR_PTR when WRAPPED is set and entry 0 otherwise.

The trigger-to-stop latency is fixed at 6 cycles and DBG_INFO bits 23:16 report it. A capture ends on the last sample it can take, which is the 2,048th stored sample when full, the last post-trigger sample in circular mode (the trigger sample when COUNT is 0), or the sample of cycle c for a STOP in cycle c. When that sample is of cycle t, RUNNING falls and DONE rises in cycle t + 6, in both modes and whatever the qualifier, and INT_RAW.TRACE_DONE is set in cycle t + 7. For a stored last sample, t is its timestamp.

Reading the trace needs the capture stopped, because the buffer is a single-port RAM. While RUNNING is set the window reads 0, writes to DBG_TRACE_RD_PTR are ignored and a read of DBG_TRACE_RD_DATA(3) leaves PTR as it is. Otherwise the window always shows entry PTR as it is stored, from the cycle in which RUNNING falls. A write to DBG_TRACE_RD_PTR loads the window before the next APB access reads it. A read of DBG_TRACE_RD_DATA(3) advances PTR by one, wrapping after 2,047, and loads the next entry, so software can read the buffer with four reads an entry. An entry that no capture has written since reset holds no defined value.

=======  =======  ==================================================
Bits     Field    Contents
=======  =======  ==================================================
63:0     LANE     the lane chosen by DBG_TRACE_CTRL.LANE
95:64    TIME     bits 31:0 of the sample's cycle number since reset
98:96    STATE    trigger engine state before the sample
99       TRIGGER  this sample fired the capture's trigger
103:100  CMP      comparator matches
105:104  CNT_HIT  counter hits
107:106  EVT      the two selected events
127:108  ZERO     reads 0
=======  =======  ==================================================

The cycle number counts from cycle 0 as defined in the reset section. For example, a ReadShared on ``s_req`` in cycle 1,500 with lane 0 on REQ_IN is stored with TIME 1,500 and a lane whose VALID, OPCODE (0x0), NODE, LINE and QoS are those of the flit.

DBG_INFO reads 2,048 in bits 11:0 (trace depth), 4 in bits 15:12 (lanes), the trigger-to-stop latency in bits 23:16 and 8 in bits 27:24 (trigger states).

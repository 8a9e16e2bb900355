// Galago-HA shared opcodes, flit fields and internal op codes
`ifndef GHA_DEFS_VH
`define GHA_DEFS_VH

// flit field widths, fixed by the protocol in both builds
`define GHA_ADDR_W 48
`define GHA_LINE_W 42
`define GHA_OFFSET_W 6
`define GHA_NODE_W 4
`define GHA_TXN_W 8
`define GHA_HTID_W 7
`define GHA_QOS_W 2
`define GHA_REQ_OP_W 5
`define GHA_SNP_OP_W 3
`define GHA_RSP_OP_W 3
`define GHA_DAT_OP_W 2
`define GHA_STATE_W 3
`define GHA_ACKCNT_W 4
`define GHA_ERR_W 2
`define GHA_DATA_W 256
`define GHA_BE_W 32
`define GHA_LINE_BYTES 64
`define GHA_LINE_BE_W 64

// credits
`define GHA_REQ_CREDITS 4
`define GHA_RSP_IN_CREDITS 8
`define GHA_DAT_IN_CREDITS 8
`define GHA_CRD_CNT_W 4
`define GHA_APB_ADDR_W 12

// request opcodes
`define GHA_REQ_READ_SHARED 5'h00
`define GHA_REQ_READ_UNIQUE 5'h01
`define GHA_REQ_UPGRADE 5'h02
`define GHA_REQ_WRITE_BACK 5'h03
`define GHA_REQ_EVICT 5'h04
`define GHA_REQ_WRITE_UNIQUE_FULL 5'h05
`define GHA_REQ_WRITE_UNIQUE_PTL 5'h06
`define GHA_REQ_CLEAN_SHARED 5'h07
`define GHA_REQ_CLEAN_INVALID 5'h08
`define GHA_REQ_DOMAIN_EXIT 5'h09
`define GHA_REQ_ATOMIC_STORE 5'h0A
`define GHA_REQ_ATOMIC_LOAD 5'h0B
`define GHA_REQ_ATOMIC_SWAP 5'h0C
`define GHA_REQ_ATOMIC_COMPARE 5'h0D
`define GHA_REQ_STASH_ONCE_SHARED 5'h0E
`define GHA_REQ_STASH_ONCE_UNIQUE 5'h0F

// atomic operation and operand size of the request flit
`define GHA_ATOP_W 3
`define GHA_ATOP_ADD 3'h0
`define GHA_ATOP_CLR 3'h1
`define GHA_ATOP_EOR 3'h2
`define GHA_ATOP_SET 3'h3
`define GHA_ATOP_SMAX 3'h4
`define GHA_ATOP_SMIN 3'h5
`define GHA_ATOP_UMAX 3'h6
`define GHA_ATOP_UMIN 3'h7
`define GHA_ATSIZE_W 3
`define GHA_ATSIZE_1 3'h0
`define GHA_ATSIZE_2 3'h1
`define GHA_ATSIZE_4 3'h2
`define GHA_ATSIZE_8 3'h3
`define GHA_ATSIZE_16 3'h4

// snoop opcodes
`define GHA_SNP_FWD_SHARED 3'h0
`define GHA_SNP_FWD_UNIQUE 3'h1
`define GHA_SNP_INV 3'h2
`define GHA_SNP_CLEAN_INV 3'h3
`define GHA_SNP_CLEAN_SHARED 3'h4
`define GHA_SNP_STASH_UNIQUE 3'h5
`define GHA_SNP_STASH_SHARED 3'h6

// response opcodes; InvAck travels between requesters only
`define GHA_RSP_COMP 3'h0
`define GHA_RSP_DBID 3'h1
`define GHA_RSP_COMP_STALE 3'h2
`define GHA_RSP_SNP_RESP 3'h3
`define GHA_RSP_COMP_ACK 3'h4
`define GHA_RSP_INV_ACK 3'h5
`define GHA_RSP_SNP_RESP_PULL 3'h6

// data opcodes; FwdData travels between requesters only
`define GHA_DAT_COMP_DATA 2'h0
`define GHA_DAT_WR_DATA 2'h1
`define GHA_DAT_SNP_RESP_DATA 2'h2
`define GHA_DAT_FWD_DATA 2'h3

// cache line states
`define GHA_ST_I 3'h0
`define GHA_ST_S 3'h1
`define GHA_ST_E 3'h2
`define GHA_ST_O 3'h3
`define GHA_ST_M 3'h4

// error field of Comp and CompData
`define GHA_ERR_OK 2'h0
`define GHA_ERR_DATA 2'h1
`define GHA_ERR_PROTOCOL 2'h2

// AXI
`define GHA_AXI_LEN_LINE 8'd1
`define GHA_AXI_SIZE_32B 3'd5
`define GHA_AXI_BURST_INCR 2'b01
`define GHA_AXI_RESP_OKAY 2'b00
`define GHA_AXI_RESP_EXOKAY 2'b01
`define GHA_AXI_RESP_SLVERR 2'b10
`define GHA_AXI_RESP_DECERR 2'b11

// snoop filter banks
`define GHA_SF_BANKS 4
`define GHA_SF_BANK_W 2
`define GHA_ECC_W 7

// pipeline op types
`define GHA_OP_TYPE_W 3
`define GHA_OP_NEW 3'h0
`define GHA_OP_WAKE 3'h1
`define GHA_OP_HANDOFF 3'h2
`define GHA_OP_FINAL 3'h3
`define GHA_OP_RECALL 3'h4
`define GHA_OP_FILL 3'h5
`define GHA_OP_RETRY 3'h6
`define GHA_OP_WALK 3'h7

// egress jobs
`define GHA_EGR_KIND_W 2
`define GHA_EGR_COMP 2'h0
`define GHA_EGR_DBID 2'h1
`define GHA_EGR_COMP_STALE 2'h2
`define GHA_EGR_COMP_DATA 2'h3

// error log classes
`define GHA_ERRC_W 4
`define GHA_ERRC_NONE 4'h0
`define GHA_ERRC_SF_CORRECTED 4'h1
`define GHA_ERRC_SF_UNCORRECTABLE 4'h2
`define GHA_ERRC_AXI_READ 4'h3
`define GHA_ERRC_AXI_WRITE 4'h4
`define GHA_ERRC_REQ_OFFLINE 4'h5
`define GHA_ERRC_REQ_CREDIT 4'h6
`define GHA_ERRC_ILLEGAL_OPCODE 4'h7
`define GHA_ERRC_READ_FROM_OWNER 4'h8
`define GHA_ERRC_UNEXPECTED_RSP 4'h9
`define GHA_ERRC_UNEXPECTED_DAT 4'hA
`define GHA_ERRC_ATOMIC_MALFORMED 4'hB
`define GHA_ERRC_STASH_TARGET 4'hC

// event numbers for the event counters
`define GHA_EVT_W 5
`define GHA_EVT_NUM 30
`define GHA_EVT_CYCLE 5'd0
`define GHA_EVT_REQ_ACCEPT 5'd1
`define GHA_EVT_OP_ISSUE 5'd2
`define GHA_EVT_SF_HIT 5'd3
`define GHA_EVT_SF_MISS 5'd4
`define GHA_EVT_SF_VICTIM 5'd5
`define GHA_EVT_RECALL 5'd6
`define GHA_EVT_CHAIN_APPEND 5'd7
`define GHA_EVT_HANDOFF 5'd8
`define GHA_EVT_SNP_SENT 5'd9
`define GHA_EVT_SNP_RESP 5'd10
`define GHA_EVT_FWD 5'd11
`define GHA_EVT_AXI_AR 5'd12
`define GHA_EVT_AXI_R_BEAT 5'd13
`define GHA_EVT_AXI_AW 5'd14
`define GHA_EVT_AXI_B 5'd15
`define GHA_EVT_RSP_SENT 5'd16
`define GHA_EVT_DAT_SENT 5'd17
`define GHA_EVT_COMP_STALE 5'd18
`define GHA_EVT_ECC_CORRECTED 5'd19
`define GHA_EVT_ECC_UNCORRECTABLE 5'd20
`define GHA_EVT_ERROR 5'd21
`define GHA_EVT_BANK_BLOCK 5'd22
`define GHA_EVT_TRK_FULL 5'd23
`define GHA_EVT_ATOMIC_EXEC 5'd24
`define GHA_EVT_LINE_PASS 5'd25
`define GHA_EVT_STASH_SNP 5'd26
`define GHA_EVT_STASH_PULL 5'd27
`define GHA_EVT_STASH_DECLINE 5'd28
`define GHA_EVT_STASH_DROP 5'd29

// debug unit sizes
`define GHA_DBG_LANES 4
`define GHA_DBG_LANE_W 64
`define GHA_DBG_GROUP_W 4
`define GHA_DBG_CMPS 4
`define GHA_DBG_STATES 8
`define GHA_DBG_STATE_W 3
`define GHA_DBG_BRANCHES 4
`define GHA_DBG_INPUTS 8
`define GHA_DBG_CNT_W 32
`define GHA_DBG_TRACE_DEPTH 2048
`define GHA_DBG_TRACE_PTR_W 11
`define GHA_DBG_TRACE_W 128
`define GHA_DBG_STOP_LATENCY 6

// probe lane header
`define GHA_LANE_VALID 0
`define GHA_LANE_OPCODE 4:1
`define GHA_LANE_OPCODE_W 4
`define GHA_LANE_NODE 8:5
`define GHA_LANE_HTID 15:9
`define GHA_LANE_LINE 57:16
`define GHA_LANE_EXTRA 63:58

// probe groups
`define GHA_PRB_OFF 4'd0
`define GHA_PRB_REQ_IN 4'd1
`define GHA_PRB_SNP_OUT 4'd2
`define GHA_PRB_RSP_IN 4'd3
`define GHA_PRB_RSP_OUT 4'd4
`define GHA_PRB_DAT_IN 4'd5
`define GHA_PRB_DAT_OUT 4'd6
`define GHA_PRB_AXI_AR 4'd7
`define GHA_PRB_AXI_R 4'd8
`define GHA_PRB_AXI_AW 4'd9
`define GHA_PRB_AXI_B 4'd10
`define GHA_PRB_PIPE_ISSUE 4'd11
`define GHA_PRB_PIPE_DECIDE 4'd12
`define GHA_PRB_TRK_ALLOC 4'd13
`define GHA_PRB_TRK_FREE 4'd14
`define GHA_PRB_SF_LOOKUP 4'd15

// interrupt sources, the bit of INT_RAW
`define GHA_INT_SF_UNCORRECTABLE 0
`define GHA_INT_SF_CORRECTED 1
`define GHA_INT_AXI_ERROR 2
`define GHA_INT_PROTOCOL_ERROR 3
`define GHA_INT_TRIGGER 4
`define GHA_INT_CHECKER_FAIL 5
`define GHA_INT_TRACE_DONE 6
`define GHA_INT_INJECT_DONE 7
`define GHA_INT_ERR_OVERFLOW 8

`endif

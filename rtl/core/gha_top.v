// Galago-HA home agent top level
`include "gha_defs.vh"

module gha_top #(
    parameter N_REQ = 16,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096,
    parameter N_TRK = 128,
    parameter N_RD = 96
) (
    input wire clk,
    input wire rst_n,

    // request class
    input wire s_req_valid,
    input wire [`GHA_REQ_OP_W-1:0] s_req_opcode,
    input wire [`GHA_NODE_W-1:0] s_req_src,
    input wire [`GHA_TXN_W-1:0] s_req_txn_id,
    input wire [`GHA_QOS_W-1:0] s_req_qos,
    input wire [`GHA_ADDR_W-1:0] s_req_addr,
    input wire [`GHA_ATOP_W-1:0] s_req_atomic_op,
    input wire [`GHA_ATSIZE_W-1:0] s_req_size,
    input wire s_req_stash_valid,
    input wire [`GHA_NODE_W-1:0] s_req_stash_tgt,
    output wire [N_REQ-1:0] s_req_crd_rtn,

    // snoop class
    output wire m_snp_valid,
    output wire [`GHA_SNP_OP_W-1:0] m_snp_opcode,
    output wire [`GHA_NODE_W-1:0] m_snp_tgt,
    output wire [`GHA_HTID_W-1:0] m_snp_htid,
    output wire [`GHA_ADDR_W-1:0] m_snp_addr,
    output wire [`GHA_NODE_W-1:0] m_snp_fwd_id,
    output wire [`GHA_TXN_W-1:0] m_snp_fwd_txn_id,
    output wire m_snp_ack_to_req,
    input wire m_snp_crd_rtn,

    // response class, inbound
    input wire s_rsp_valid,
    input wire [`GHA_RSP_OP_W-1:0] s_rsp_opcode,
    input wire [`GHA_NODE_W-1:0] s_rsp_src,
    input wire [`GHA_HTID_W-1:0] s_rsp_htid,
    input wire [`GHA_TXN_W-1:0] s_rsp_txn_id,
    input wire [`GHA_STATE_W-1:0] s_rsp_state,
    input wire s_rsp_with_data,
    input wire s_rsp_pass_dirty,
    input wire s_rsp_from_buf,
    output wire s_rsp_crd_rtn,

    // response class, outbound
    output wire m_rsp_valid,
    output wire [`GHA_RSP_OP_W-1:0] m_rsp_opcode,
    output wire [`GHA_NODE_W-1:0] m_rsp_tgt,
    output wire [`GHA_TXN_W-1:0] m_rsp_txn_id,
    output wire [`GHA_HTID_W-1:0] m_rsp_htid,
    output wire [`GHA_STATE_W-1:0] m_rsp_state,
    output wire [`GHA_ACKCNT_W-1:0] m_rsp_ack_cnt,
    output wire m_rsp_fwd,
    output wire [`GHA_ERR_W-1:0] m_rsp_err,
    input wire m_rsp_crd_rtn,

    // data class, inbound
    input wire s_dat_valid,
    input wire [`GHA_DAT_OP_W-1:0] s_dat_opcode,
    input wire [`GHA_NODE_W-1:0] s_dat_src,
    input wire [`GHA_HTID_W-1:0] s_dat_htid,
    input wire s_dat_beat,
    input wire [`GHA_DATA_W-1:0] s_dat_data,
    input wire [`GHA_BE_W-1:0] s_dat_be,
    input wire s_dat_poison,
    output wire s_dat_crd_rtn,

    // data class, outbound
    output wire m_dat_valid,
    output wire [`GHA_DAT_OP_W-1:0] m_dat_opcode,
    output wire [`GHA_NODE_W-1:0] m_dat_tgt,
    output wire [`GHA_TXN_W-1:0] m_dat_txn_id,
    output wire [`GHA_HTID_W-1:0] m_dat_htid,
    output wire m_dat_beat,
    output wire [`GHA_DATA_W-1:0] m_dat_data,
    output wire m_dat_poison,
    output wire [`GHA_STATE_W-1:0] m_dat_state,
    output wire [`GHA_ACKCNT_W-1:0] m_dat_ack_cnt,
    output wire [`GHA_ERR_W-1:0] m_dat_err,
    input wire m_dat_crd_rtn,

    // AXI4 memory master
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`GHA_HTID_W-1:0] m_axi_awid,
    output wire [`GHA_ADDR_W-1:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire [3:0] m_axi_awqos,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    output wire [`GHA_DATA_W-1:0] m_axi_wdata,
    output wire [`GHA_BE_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    input wire [`GHA_HTID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [`GHA_HTID_W-1:0] m_axi_arid,
    output wire [`GHA_ADDR_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire [3:0] m_axi_arqos,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [`GHA_HTID_W-1:0] m_axi_rid,
    input wire [`GHA_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,

    // APB4 register slave
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`GHA_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [3:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,

    // coherence domain membership
    input wire [N_REQ-1:0] dom_req,
    output wire [N_REQ-1:0] dom_ack,

    output wire irq
);

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam RD_CNT_W = $clog2(N_RD + 1);
  localparam LINE_W = `GHA_LINE_W;
  localparam ERR_SOURCES = 7;
  localparam ERR_REC_W = 1 + `GHA_ERRC_W + REQ_W + `GHA_LINE_W;

  // reset sweep and domain state
  wire sweep_done;
  wire sweep_last;
  wire [N_REQ-1:0] online;
  wire [N_REQ-1:0] credit_grant;

  // domain exit
  wire exit_accept;
  wire [REQ_W-1:0] exit_src;
  wire [N_REQ-1:0] req_pending;
  wire [N_REQ-1:0] req_live;
  wire [N_TRK-1:0] busy_live;
  wire [N_REQ-1:0] exiting;
  wire [N_REQ-1:0] quiet;
  wire [N_REQ-1:0] exit_release;
  wire [N_REQ-1:0] exit_done;
  wire walk_valid;
  wire [SET_W-1:0] walk_set;
  wire [REQ_W-1:0] walk_req;
  wire [WAY_W-1:0] walk_cursor;
  wire walk_grant;
  wire s5_walk_found;
  wire s5_walk_wild;
  wire s5_walk_more;
  wire [WAY_W-1:0] s5_walk_way;
  wire [LINE_W-1:0] s5_walk_line;
  wire rc_walk;
  wire [REQ_W-1:0] rc_walk_src;

  // An exiting requester is left out of every decision once its walk is clean.
  wire [N_REQ-1:0] dec_online = online & ~quiet;

  // register overrides
  wire throttle_en;
  wire [REQ_W-1:0] throttle_req;
  wire [2:0] throttle_limit;
  wire [7:0] age_limit;
  wire stash_en;
  wire [SF_WAYS-1:0] way_disable;
  wire force_bcast;
  wire inj_arm;
  wire inj_double;
  wire [SET_W-1:0] inj_set;
  wire [WAY_W-1:0] inj_way;
  wire inj_done;

  // new requests into the issue pick
  wire new_valid;
  wire [`GHA_REQ_OP_W-1:0] new_opcode;
  wire [REQ_W-1:0] new_src;
  wire [`GHA_TXN_W-1:0] new_txn_id;
  wire [`GHA_QOS_W-1:0] new_qos;
  wire [LINE_W-1:0] new_line;
  wire [SET_W-1:0] new_set;
  wire [`GHA_ATOP_W-1:0] new_atomic_op;
  wire [`GHA_ATSIZE_W-1:0] new_atomic_size;
  wire [`GHA_OFFSET_W-1:0] new_atomic_offset;
  wire new_malformed;
  wire new_stash;
  wire [`GHA_NODE_W-1:0] new_stash_tgt;
  wire new_grant;
  wire [`GHA_SF_BANKS-1:0] issue_bank_ok;
  wire [`GHA_SF_BANKS-1:0] pipe_set_valid;
  wire [`GHA_SF_BANKS*SET_W-1:0] pipe_set;
  wire [N_REQ-1:0] trk_can_alloc;
  wire trk_shared_full;

  // internal op sources
  wire hf_valid;
  wire [`GHA_OP_TYPE_W-1:0] hf_type;
  wire [TRK_W-1:0] hf_trk;
  wire [TRK_W-1:0] hf_trk2;
  wire [LINE_W-1:0] hf_line;
  wire [SET_W-1:0] hf_set;
  wire hf_now;
  wire hf_queue_valid;
  wire [SET_W-1:0] hf_queue_set;
  wire hf_grant;
  wire wake_valid;
  wire [TRK_W-1:0] wake_trk;
  wire [LINE_W-1:0] wake_line;
  wire [SET_W-1:0] wake_set;
  wire wake_grant;
  wire bi_valid;
  wire [`GHA_OP_TYPE_W-1:0] bi_type;
  wire [TRK_W-1:0] bi_trk;
  wire [TRK_W-1:0] bi_trk2;
  wire [LINE_W-1:0] bi_line;
  wire [SET_W-1:0] bi_set;
  wire bi_grant;

  // pipeline S2 to S4
  wire s2_valid;
  wire [`GHA_OP_TYPE_W-1:0] s2_type;
  wire [TRK_W-1:0] s2_trk;
  wire [TRK_W-1:0] s2_trk2;
  wire [LINE_W-1:0] s2_line;
  wire [SET_W-1:0] s2_set;
  wire [`GHA_REQ_OP_W-1:0] s2_opcode;
  wire [REQ_W-1:0] s2_src;
  wire [`GHA_TXN_W-1:0] s2_txn_id;
  wire [`GHA_QOS_W-1:0] s2_qos;
  wire [`GHA_ATOP_W-1:0] s2_atomic_op;
  wire [`GHA_ATSIZE_W-1:0] s2_atomic_size;
  wire [`GHA_OFFSET_W-1:0] s2_atomic_offset;
  wire s2_malformed;
  wire s2_stash;
  wire [`GHA_NODE_W-1:0] s2_stash_tgt;
  wire [TRK_W-1:0] s2_alloc_trk;
  wire s3_chained;
  wire s4_valid;
  wire [`GHA_OP_TYPE_W-1:0] s4_type;
  wire [TRK_W-1:0] s4_trk;
  wire [TRK_W-1:0] s4_trk2;
  wire [SET_W-1:0] s4_set;
  wire [SF_WAYS-1:0] s4_busy_ways;
  wire [SF_WAYS-1:0] s4_reserved_ways;

  // pipeline S5 record
  wire s5_valid;
  wire [`GHA_OP_TYPE_W-1:0] s5_type;
  wire [TRK_W-1:0] s5_trk;
  wire [TRK_W-1:0] s5_trk2;
  wire [LINE_W-1:0] s5_line;
  wire [SET_W-1:0] s5_set;
  wire s5_hit;
  wire [WAY_W-1:0] s5_hit_way;
  wire [N_REQ-1:0] s5_presence;
  wire s5_owner_valid;
  wire [REQ_W-1:0] s5_owner;
  wire s5_wildcard;
  wire s5_no_good_way;
  wire s5_way_valid;
  wire [WAY_W-1:0] s5_way;
  wire s5_way_free;
  wire [LINE_W-1:0] s5_victim_line;
  wire [N_REQ-1:0] s5_victim_presence;
  wire s5_victim_owner_valid;
  wire [REQ_W-1:0] s5_victim_owner;
  wire s5_victim_busy;
  wire s5_force_bcast;
  wire s5_stash_en;

  // tracker fields at S5
  wire s5_a_kind_recall;
  wire [`GHA_REQ_OP_W-1:0] s5_a_opcode;
  wire [REQ_W-1:0] s5_a_src;
  wire [`GHA_TXN_W-1:0] s5_a_txn_id;
  wire s5_a_way_valid;
  wire [WAY_W-1:0] s5_a_way;
  wire s5_a_from_buf;
  wire s5_a_pass_dirty;
  wire s5_a_rd_issued;
  wire s5_a_wildcard_done;
  wire s5_a_malformed;
  wire s5_a_stash;
  wire [`GHA_NODE_W-1:0] s5_a_stash_tgt;
  wire s5_a_stash_live;
  wire s5_a_stash_pulled;
  wire s5_a_stash_grant_e;
  wire [TRK_W-1:0] s5_a_miss_trk;
  wire [TRK_W-1:0] s5_a_recall_trk;
  wire [`GHA_REQ_OP_W-1:0] s5_b_opcode;
  wire [REQ_W-1:0] s5_b_src;
  wire [`GHA_TXN_W-1:0] s5_b_txn_id;
  wire s5_b_rd_issued;
  wire s5_b_wildcard_done;
  wire s5_b_stash;
  wire [`GHA_NODE_W-1:0] s5_b_stash_tgt;
  wire s5_set_retry_wait;
  wire s5_b_kind_recall;
  wire [WAY_W-1:0] s5_b_way;
  wire rc_avail;
  wire [TRK_W-1:0] rc_trk;

  // decision outputs
  wire wr_en;
  wire [WAY_W-1:0] wr_way;
  wire wr_valid;
  wire [N_REQ-1:0] wr_presence;
  wire wr_owner_valid;
  wire [REQ_W-1:0] wr_owner;
  wire upd_valid;
  wire [TRK_W-1:0] upd_trk;
  wire upd_way_valid;
  wire [WAY_W-1:0] upd_way;
  wire upd_ack_pend;
  wire upd_wrdata_pend;
  wire upd_rd_issued;
  wire upd_snp_pend;
  wire upd_final_pend;
  wire upd_fill_pend;
  wire upd_retry_pend;
  wire upd_wildcard;
  wire upd_comp_deferred;
  wire upd_compdata;
  wire [`GHA_STATE_W-1:0] upd_dat_state;
  wire [`GHA_ACKCNT_W-1:0] upd_ack_cnt;
  wire [`GHA_ERR_W-1:0] upd_err;
  wire upd_fwd;
  wire upd_rsp_now;
  wire upd_done_now;
  wire upd_stash_go;
  wire upd_stash_grant_e;
  wire head_done_valid;
  wire [TRK_W-1:0] head_done_trk;
  wire rc_alloc;
  wire [LINE_W-1:0] rc_line;
  wire [SET_W-1:0] rc_set;
  wire [WAY_W-1:0] rc_way;
  wire [TRK_W-1:0] rc_miss_trk;
  wire rc_snp_sent;
  wire rc_chain;
  wire fill_done_valid;
  wire [TRK_W-1:0] fill_miss_trk;
  wire [TRK_W-1:0] fill_recall_trk;

  // snoop jobs and answers
  wire sj_valid;
  wire [TRK_W-1:0] sj_trk;
  wire [LINE_W-1:0] sj_line;
  wire [REQ_W-1:0] sj_req;
  wire [`GHA_TXN_W-1:0] sj_req_txn;
  wire sj_fwd_valid;
  wire [`GHA_SNP_OP_W-1:0] sj_fwd_opcode;
  wire [REQ_W-1:0] sj_fwd_tgt;
  wire [N_REQ-1:0] sj_inv_mask;
  wire [`GHA_SNP_OP_W-1:0] sj_inv_opcode;
  wire sj_ack_to_req;
  wire [4:0] sj_home_cnt;
  wire ss_valid;
  wire [TRK_W-1:0] ss_trk;
  wire [LINE_W-1:0] ss_line;
  wire [REQ_W-1:0] ss_tgt;
  wire [`GHA_SNP_OP_W-1:0] ss_opcode;
  wire ss_after_job;
  wire stash_rsp_valid;
  wire [TRK_W-1:0] stash_rsp_trk;
  wire stash_rsp_pull;
  wire [`GHA_TXN_W-1:0] stash_rsp_txn;
  wire snp_done_valid;
  wire [TRK_W-1:0] snp_done_trk;
  wire snp_done_from_buf;
  wire snp_done_pass_dirty;
  wire snp_done_with_data;
  wire ack_valid;
  wire [TRK_W-1:0] ack_trk;
  wire resp_valid;
  wire [N_TRK-1:0] resp_one_left;

  // memory jobs
  wire ar_valid;
  wire [TRK_W-1:0] ar_trk;
  wire [LINE_W-1:0] ar_line;
  wire mw_valid;
  wire [TRK_W-1:0] mw_trk;
  wire [LINE_W-1:0] mw_line;
  wire mw_masked;
  wire mw_ready;
  wire rd_done_valid;
  wire [TRK_W-1:0] rd_done_trk;
  wire rd_done_err;
  wire wr_done_valid;
  wire [TRK_W-1:0] wr_done_trk;
  wire wr_done_err;
  wire [RD_CNT_W-1:0] rd_inflight;

  // egress jobs
  wire egr1_valid;
  wire [`GHA_EGR_KIND_W-1:0] egr1_kind;
  wire [TRK_W-1:0] egr1_trk;
  wire [REQ_W-1:0] egr1_tgt;
  wire [`GHA_TXN_W-1:0] egr1_txn_id;
  wire [`GHA_STATE_W-1:0] egr1_state;
  wire [`GHA_ACKCNT_W-1:0] egr1_ack_cnt;
  wire egr1_fwd;
  wire [`GHA_ERR_W-1:0] egr1_err;
  wire egr2_valid;
  wire [`GHA_EGR_KIND_W-1:0] egr2_kind;
  wire [TRK_W-1:0] egr2_trk;
  wire [REQ_W-1:0] egr2_tgt;
  wire [`GHA_TXN_W-1:0] egr2_txn_id;
  wire [`GHA_STATE_W-1:0] egr2_state;
  wire [`GHA_ACKCNT_W-1:0] egr2_ack_cnt;
  wire egr2_fwd;
  wire [`GHA_ERR_W-1:0] egr2_err;
  wire egr2_single;
  wire egr2_beat;
  wire egr2_stash;
  wire egr2_ready;
  wire rsp_sent_valid;
  wire [TRK_W-1:0] rsp_sent_trk;
  wire dat_sent_valid;
  wire [TRK_W-1:0] dat_sent_trk;

  // atomic execution
  wire exec_valid;
  wire [TRK_W-1:0] exec_trk;
  wire exec_pass;
  wire [TRK_W-1:0] exec_pass_trk;
  wire [`GHA_REQ_OP_W-1:0] exec_opcode;
  wire [`GHA_ATOP_W-1:0] exec_atomic_op;
  wire [`GHA_ATSIZE_W-1:0] exec_size;
  wire [`GHA_OFFSET_W-1:0] exec_offset;
  wire exec_ready;
  wire exec_done_valid;
  wire [TRK_W-1:0] exec_done_trk;
  wire exec_done_err;
  wire exec_done_dirty;
  wire exec_done_failed;

  // data buffer
  wire slot_clear_valid;
  wire [TRK_W-1:0] slot_clear_trk;
  wire slot_reset_valid;
  wire [TRK_W-1:0] slot_reset_trk;
  wire [N_TRK-1:0] expect_wrdata;
  wire [N_TRK-1:0] expect_snpdata;
  wire wrdata_done_valid;
  wire [TRK_W-1:0] wrdata_done_trk;
  wire snpdata_done_valid;
  wire [TRK_W-1:0] snpdata_done_trk;
  wire dat_poison;
  wire r_wr_valid;
  wire [TRK_W-1:0] r_wr_trk;
  wire r_wr_beat;
  wire [`GHA_DATA_W-1:0] r_wr_data;
  wire r_wr_poison;
  wire r_wr_ready;
  wire rda_valid;
  wire [TRK_W-1:0] rda_trk;
  wire rda_beat;
  wire rda_ready;
  wire [`GHA_DATA_W-1:0] rda_data;
  wire rda_poison;
  wire rda_poison_any;
  wire rda_data_valid;
  wire rdb_valid;
  wire [TRK_W-1:0] rdb_trk;
  wire rdb_beat;
  wire rdb_ready;
  wire [`GHA_DATA_W-1:0] rdb_data;
  wire [`GHA_BE_W-1:0] rdb_strb;
  wire rdb_data_valid;

  // back-invalidation requests from the tracker
  wire rc_done_valid;
  wire [TRK_W-1:0] rc_done_recall_trk;
  wire [TRK_W-1:0] rc_done_miss_trk;
  wire [TRK_W-1:0] fill_look_trk;
  wire [LINE_W-1:0] fill_look_line;
  wire [SET_W-1:0] fill_look_set;
  wire retry_valid;
  wire [TRK_W-1:0] retry_trk;
  wire [TRK_W-1:0] retry_look_trk;
  wire [LINE_W-1:0] retry_look_line;
  wire [SET_W-1:0] retry_look_set;

  // error reports, one record a source
  wire ingress_err_valid;
  wire [`GHA_ERRC_W-1:0] ingress_err_class;
  wire [REQ_W-1:0] ingress_err_src;
  wire [LINE_W-1:0] ingress_err_line;
  wire trk_err_valid;
  wire [`GHA_ERRC_W-1:0] trk_err_class;
  wire [REQ_W-1:0] trk_err_src;
  wire [LINE_W-1:0] trk_err_line;
  wire dec_err_valid;
  wire [`GHA_ERRC_W-1:0] dec_err_class;
  wire [REQ_W-1:0] dec_err_src;
  wire [LINE_W-1:0] dec_err_line;
  wire snp_err_valid;
  wire [`GHA_ERRC_W-1:0] snp_err_class;
  wire [REQ_W-1:0] snp_err_src;
  wire [LINE_W-1:0] snp_err_line;
  wire dbuf_err_valid;
  wire [`GHA_ERRC_W-1:0] dbuf_err_class;
  wire [REQ_W-1:0] dbuf_err_src;
  wire [LINE_W-1:0] dbuf_err_line;
  wire axi_err_valid;
  wire [`GHA_ERRC_W-1:0] axi_err_class;
  wire [REQ_W-1:0] axi_err_src;
  wire [LINE_W-1:0] axi_err_line;
  wire axi_wr_err_valid;
  wire [`GHA_ERRC_W-1:0] axi_wr_err_class;
  wire [REQ_W-1:0] axi_wr_err_src;
  wire [LINE_W-1:0] axi_wr_err_line;
  wire ecc_corr_valid;
  wire ecc_uncorr_valid;
  wire [SET_W-1:0] ecc_set;
  wire [WAY_W-1:0] ecc_way;
  wire [`GHA_ECC_W-1:0] ecc_syndrome;

  // events and queue levels
  wire [`GHA_EVT_NUM-1:0] events;
  wire [TRK_W:0] occupancy;
  localparam SNP_FLITS_W = $clog2(N_TRK * N_REQ + 1);
  wire [SNP_FLITS_W-1:0] snp_flits_waiting;
  wire [TRK_W:0] snp_queue_depth;
  wire [TRK_W:0] egr_depth;
  wire [TRK_W+1:0] egr_queue_depth;
  wire evt_fwd;
  wire evt_req_accept;
  wire evt_op_issue;
  wire evt_hit;
  wire evt_miss;
  wire evt_victim;
  wire evt_bank_block;
  wire evt_append;
  wire evt_handoff;
  wire evt_atomic_exec;
  wire evt_line_pass;
  wire evt_snp_sent;
  wire evt_snp_resp;
  wire evt_ar;
  wire evt_r_beat;
  wire evt_aw;
  wire evt_b;
  wire evt_rsp_sent;
  wire evt_dat_sent;
  wire evt_comp_stale;
  wire evt_stash_snp;
  wire evt_stash_pull;
  wire evt_stash_decline;
  wire evt_stash_drop;

  // a miss that reserves its victim's way
  wire victim_taken = upd_valid && upd_fill_pend;

  // event vector
  assign events[`GHA_EVT_CYCLE] = 1'b1;
  assign events[`GHA_EVT_REQ_ACCEPT] = evt_req_accept;
  assign events[`GHA_EVT_OP_ISSUE] = evt_op_issue;
  assign events[`GHA_EVT_SF_HIT] = evt_hit;
  assign events[`GHA_EVT_SF_MISS] = evt_miss;
  assign events[`GHA_EVT_SF_VICTIM] = evt_victim;
  assign events[`GHA_EVT_RECALL] = rc_alloc;
  assign events[`GHA_EVT_CHAIN_APPEND] = evt_append;
  assign events[`GHA_EVT_HANDOFF] = evt_handoff;
  assign events[`GHA_EVT_SNP_SENT] = evt_snp_sent;
  assign events[`GHA_EVT_SNP_RESP] = evt_snp_resp;
  assign events[`GHA_EVT_FWD] = evt_fwd;

  assign events[`GHA_EVT_AXI_AR] = evt_ar;
  assign events[`GHA_EVT_AXI_R_BEAT] = evt_r_beat;
  assign events[`GHA_EVT_AXI_AW] = evt_aw;
  assign events[`GHA_EVT_AXI_B] = evt_b;
  assign events[`GHA_EVT_RSP_SENT] = evt_rsp_sent;
  assign events[`GHA_EVT_DAT_SENT] = evt_dat_sent;
  assign events[`GHA_EVT_COMP_STALE] = evt_comp_stale;
  assign events[`GHA_EVT_ECC_CORRECTED] = ecc_corr_valid;
  assign events[`GHA_EVT_ECC_UNCORRECTABLE] = ecc_uncorr_valid;
  assign events[`GHA_EVT_ERROR] = ingress_err_valid || trk_err_valid || dec_err_valid ||
      snp_err_valid || dbuf_err_valid || axi_err_valid || axi_wr_err_valid || ecc_corr_valid ||
      ecc_uncorr_valid;
  assign events[`GHA_EVT_BANK_BLOCK] = evt_bank_block;
  assign events[`GHA_EVT_TRK_FULL] = trk_shared_full;
  assign events[`GHA_EVT_ATOMIC_EXEC] = evt_atomic_exec;
  assign events[`GHA_EVT_LINE_PASS] = evt_line_pass;
  assign events[`GHA_EVT_STASH_SNP] = evt_stash_snp;
  assign events[`GHA_EVT_STASH_PULL] = evt_stash_pull;
  assign events[`GHA_EVT_STASH_DECLINE] = evt_stash_decline;
  assign events[`GHA_EVT_STASH_DROP] = evt_stash_drop;

  // A counter adds what it sees a cycle later, so every event must reach it one cycle after it
  // happens. Most events come from a register that follows the port or the stage, and arrive
  // that way. These arrive in their own cycle and are registered here: the decision outputs,
  // the error event, the tracker pool's level, and the outbound flits, which come straight from
  // the output registers. CYCLE is constant and needs neither. The trigger engine takes the
  // events as they come and lines them up itself.
  localparam [`GHA_EVT_NUM-1:0] LATE_EVENTS = (1 << `GHA_EVT_RECALL) | (1 << `GHA_EVT_CHAIN_APPEND) |
      (1 << `GHA_EVT_HANDOFF) | (1 << `GHA_EVT_SNP_SENT) | (1 << `GHA_EVT_FWD) | (1 << `GHA_EVT_RSP_SENT) |
      (1 << `GHA_EVT_DAT_SENT) | (1 << `GHA_EVT_COMP_STALE) | (1 << `GHA_EVT_ERROR) | (1 << `GHA_EVT_TRK_FULL) |
      (1 << `GHA_EVT_STASH_SNP) | (1 << `GHA_EVT_STASH_DROP);
  reg [`GHA_EVT_NUM-1:0] late_events_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_events_reg <= {`GHA_EVT_NUM{1'b0}};
    end else begin
      late_events_reg <= events & LATE_EVENTS;
    end
  end

  wire [`GHA_EVT_NUM-1:0] evc_events = (events & ~LATE_EVENTS) | late_events_reg;

  // queue levels for the high-water marks; the snoop flit count saturates
  assign snp_queue_depth = (snp_flits_waiting > {{(SNP_FLITS_W - TRK_W - 1) {1'b0}}, {(TRK_W + 1) {1'b1}}}) ?
      {(TRK_W + 1) {1'b1}} : snp_flits_waiting[TRK_W:0];
  assign egr_queue_depth = {1'b0, egr_depth};

  // error records to the log
  wire [ERR_SOURCES*ERR_REC_W-1:0] err_records = {
    {ingress_err_valid, ingress_err_class, ingress_err_src, ingress_err_line},
    {trk_err_valid, trk_err_class, trk_err_src, trk_err_line},
    {dec_err_valid, dec_err_class, dec_err_src, dec_err_line},
    {snp_err_valid, snp_err_class, snp_err_src, snp_err_line},
    {dbuf_err_valid, dbuf_err_class, dbuf_err_src, dbuf_err_line},
    {axi_err_valid, axi_err_class, axi_err_src, axi_err_line},
    {axi_wr_err_valid, axi_wr_err_class, axi_wr_err_src, axi_wr_err_line}
  };

  // request ingress and QoS arbiter
  gha_ingress #(
      .N_REQ(N_REQ),
      .SF_SETS(SF_SETS)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(s_req_valid),
      .s_req_opcode(s_req_opcode),
      .s_req_src(s_req_src),
      .s_req_txn_id(s_req_txn_id),
      .s_req_qos(s_req_qos),
      .s_req_addr(s_req_addr),
      .s_req_atomic_op(s_req_atomic_op),
      .s_req_size(s_req_size),
      .s_req_stash_valid(s_req_stash_valid),
      .s_req_stash_tgt(s_req_stash_tgt),
      .s_req_crd_rtn(s_req_crd_rtn),
      .sweep_done(sweep_done),
      .online(online),
      .credit_grant(credit_grant),
      .throttle_en(throttle_en),
      .throttle_req(throttle_req),
      .throttle_limit(throttle_limit),
      .age_limit(age_limit),
      .issue_bank_ok(issue_bank_ok),
      .pipe_set_valid(pipe_set_valid),
      .pipe_set(pipe_set),
      .trk_can_alloc(trk_can_alloc),
      .new_valid(new_valid),
      .new_opcode(new_opcode),
      .new_src(new_src),
      .new_txn_id(new_txn_id),
      .new_qos(new_qos),
      .new_line(new_line),
      .new_set(new_set),
      .new_atomic_op(new_atomic_op),
      .new_atomic_size(new_atomic_size),
      .new_atomic_offset(new_atomic_offset),
      .new_malformed(new_malformed),
      .new_stash(new_stash),
      .new_stash_tgt(new_stash_tgt),
      .new_grant(new_grant),
      .exit_accept(exit_accept),
      .exit_src(exit_src),
      .req_pending(req_pending),
      .err_valid(ingress_err_valid),
      .err_class(ingress_err_class),
      .err_src(ingress_err_src),
      .err_line(ingress_err_line),
      .evt_req_accept(evt_req_accept)
  );

  // snoop filter pipeline
  gha_sf #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) u_sf (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .sweep_last(sweep_last),
      .new_valid(new_valid),
      .new_opcode(new_opcode),
      .new_src(new_src),
      .new_txn_id(new_txn_id),
      .new_qos(new_qos),
      .new_line(new_line),
      .new_set(new_set),
      .new_atomic_op(new_atomic_op),
      .new_atomic_size(new_atomic_size),
      .new_atomic_offset(new_atomic_offset),
      .new_malformed(new_malformed),
      .new_stash(new_stash),
      .new_stash_tgt(new_stash_tgt),
      .new_grant(new_grant),
      .hf_valid(hf_valid),
      .hf_type(hf_type),
      .hf_trk(hf_trk),
      .hf_trk2(hf_trk2),
      .hf_line(hf_line),
      .hf_set(hf_set),
      .hf_now(hf_now),
      .hf_queue_valid(hf_queue_valid),
      .hf_queue_set(hf_queue_set),
      .hf_grant(hf_grant),
      .wake_valid(wake_valid),
      .wake_trk(wake_trk),
      .wake_line(wake_line),
      .wake_set(wake_set),
      .wake_grant(wake_grant),
      .bi_valid(bi_valid),
      .bi_type(bi_type),
      .bi_trk(bi_trk),
      .bi_trk2(bi_trk2),
      .bi_line(bi_line),
      .bi_set(bi_set),
      .bi_grant(bi_grant),
      .walk_valid(walk_valid),
      .walk_set(walk_set),
      .walk_req(walk_req),
      .walk_cursor(walk_cursor),
      .walk_grant(walk_grant),
      .issue_bank_ok(issue_bank_ok),
      .pipe_set_valid(pipe_set_valid),
      .pipe_set(pipe_set),
      .s2_valid(s2_valid),
      .s2_type(s2_type),
      .s2_trk(s2_trk),
      .s2_trk2(s2_trk2),
      .s2_line(s2_line),
      .s2_set(s2_set),
      .s2_opcode(s2_opcode),
      .s2_src(s2_src),
      .s2_txn_id(s2_txn_id),
      .s2_qos(s2_qos),
      .s2_atomic_op(s2_atomic_op),
      .s2_atomic_size(s2_atomic_size),
      .s2_atomic_offset(s2_atomic_offset),
      .s2_malformed(s2_malformed),
      .s2_stash(s2_stash),
      .s2_stash_tgt(s2_stash_tgt),
      .s2_alloc_trk(s2_alloc_trk),
      .s3_chained(s3_chained),
      .s4_valid(s4_valid),
      .s4_type(s4_type),
      .s4_trk(s4_trk),
      .s4_trk2(s4_trk2),
      .s4_set(s4_set),
      .s4_busy_ways(s4_busy_ways),
      .s4_reserved_ways(s4_reserved_ways),
      .way_disable(way_disable),
      .force_bcast(force_bcast),
      .stash_en(stash_en),
      .inj_arm(inj_arm),
      .inj_double(inj_double),
      .inj_set(inj_set),
      .inj_way(inj_way),
      .inj_done(inj_done),
      .s5_valid(s5_valid),
      .s5_type(s5_type),
      .s5_trk(s5_trk),
      .s5_trk2(s5_trk2),
      .s5_line(s5_line),
      .s5_set(s5_set),
      .s5_hit(s5_hit),
      .s5_hit_way(s5_hit_way),
      .s5_presence(s5_presence),
      .s5_owner_valid(s5_owner_valid),
      .s5_owner(s5_owner),
      .s5_wildcard(s5_wildcard),
      .s5_no_good_way(s5_no_good_way),
      .s5_way_valid(s5_way_valid),
      .s5_way(s5_way),
      .s5_way_free(s5_way_free),
      .s5_victim_line(s5_victim_line),
      .s5_victim_presence(s5_victim_presence),
      .s5_victim_owner_valid(s5_victim_owner_valid),
      .s5_victim_owner(s5_victim_owner),
      .s5_victim_busy(s5_victim_busy),
      .s5_walk_found(s5_walk_found),
      .s5_walk_wild(s5_walk_wild),
      .s5_walk_more(s5_walk_more),
      .s5_walk_way(s5_walk_way),
      .s5_walk_line(s5_walk_line),
      .s5_force_bcast(s5_force_bcast),
      .s5_stash_en(s5_stash_en),
      .wr_en(wr_en),
      .wr_way(wr_way),
      .wr_valid(wr_valid),
      .wr_presence(wr_presence),
      .wr_owner_valid(wr_owner_valid),
      .wr_owner(wr_owner),
      .ecc_corr_valid(ecc_corr_valid),
      .ecc_uncorr_valid(ecc_uncorr_valid),
      .ecc_set(ecc_set),
      .ecc_way(ecc_way),
      .ecc_syndrome(ecc_syndrome),
      .evt_op_issue(evt_op_issue),
      .evt_hit(evt_hit),
      .evt_miss(evt_miss),
      .evt_victim(evt_victim),
      .evt_bank_block(evt_bank_block),
      .victim_taken(victim_taken)
  );

  // trackers and same-line chains
  gha_trk #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) u_trk (
      .clk(clk),
      .rst_n(rst_n),
      .s2_valid(s2_valid),
      .s2_type(s2_type),
      .s2_trk(s2_trk),
      .s2_trk2(s2_trk2),
      .s2_line(s2_line),
      .s2_set(s2_set),
      .s2_opcode(s2_opcode),
      .s2_src(s2_src),
      .s2_txn_id(s2_txn_id),
      .s2_qos(s2_qos),
      .s2_atomic_op(s2_atomic_op),
      .s2_atomic_size(s2_atomic_size),
      .s2_atomic_offset(s2_atomic_offset),
      .s2_malformed(s2_malformed),
      .s2_stash(s2_stash),
      .s2_stash_tgt(s2_stash_tgt),
      .s2_alloc_trk(s2_alloc_trk),
      .s3_chained(s3_chained),
      .s4_valid(s4_valid),
      .s4_type(s4_type),
      .s4_trk(s4_trk),
      .s4_trk2(s4_trk2),
      .s4_set(s4_set),
      .s4_busy_ways(s4_busy_ways),
      .s4_reserved_ways(s4_reserved_ways),
      .trk_can_alloc(trk_can_alloc),
      .trk_shared_full(trk_shared_full),
      .s5_a_kind_recall(s5_a_kind_recall),
      .s5_a_opcode(s5_a_opcode),
      .s5_a_src(s5_a_src),
      .s5_a_txn_id(s5_a_txn_id),
      .s5_a_way_valid(s5_a_way_valid),
      .s5_a_way(s5_a_way),
      .s5_a_from_buf(s5_a_from_buf),
      .s5_a_pass_dirty(s5_a_pass_dirty),
      .s5_a_rd_issued(s5_a_rd_issued),
      .s5_a_wildcard_done(s5_a_wildcard_done),
      .s5_a_malformed(s5_a_malformed),
      .s5_a_stash(s5_a_stash),
      .s5_a_stash_tgt(s5_a_stash_tgt),
      .s5_a_miss_trk(s5_a_miss_trk),
      .s5_a_recall_trk(s5_a_recall_trk),
      .s5_b_opcode(s5_b_opcode),
      .s5_b_src(s5_b_src),
      .s5_b_txn_id(s5_b_txn_id),
      .s5_b_rd_issued(s5_b_rd_issued),
      .s5_b_wildcard_done(s5_b_wildcard_done),
      .s5_b_stash(s5_b_stash),
      .s5_b_stash_tgt(s5_b_stash_tgt),
      .s5_a_stash_live(s5_a_stash_live),
      .s5_a_stash_pulled(s5_a_stash_pulled),
      .s5_a_stash_grant_e(s5_a_stash_grant_e),
      .s5_set_retry_wait(s5_set_retry_wait),
      .s5_b_kind_recall(s5_b_kind_recall),
      .s5_b_way(s5_b_way),
      .rc_avail(rc_avail),
      .rc_trk(rc_trk),
      .upd_valid(upd_valid),
      .upd_trk(upd_trk),
      .upd_way_valid(upd_way_valid),
      .upd_way(upd_way),
      .upd_ack_pend(upd_ack_pend),
      .upd_wrdata_pend(upd_wrdata_pend),
      .upd_rd_issued(upd_rd_issued),
      .upd_snp_pend(upd_snp_pend),
      .upd_final_pend(upd_final_pend),
      .upd_fill_pend(upd_fill_pend),
      .upd_retry_pend(upd_retry_pend),
      .upd_wildcard(upd_wildcard),
      .upd_comp_deferred(upd_comp_deferred),
      .upd_compdata(upd_compdata),
      .upd_dat_state(upd_dat_state),
      .upd_ack_cnt(upd_ack_cnt),
      .upd_err(upd_err),
      .upd_fwd(upd_fwd),
      .upd_rsp_now(upd_rsp_now),
      .upd_done_now(upd_done_now),
      .upd_stash_go(upd_stash_go),
      .upd_stash_grant_e(upd_stash_grant_e),
      .head_done_valid(head_done_valid),
      .head_done_trk(head_done_trk),
      .rc_alloc(rc_alloc),
      .rc_line(rc_line),
      .rc_set(rc_set),
      .rc_way(rc_way),
      .rc_miss_trk(rc_miss_trk),
      .rc_snp_sent(rc_snp_sent),
      .rc_chain(rc_chain),
      .rc_walk(rc_walk),
      .rc_walk_src(rc_walk_src),
      .fill_done_valid(fill_done_valid),
      .fill_miss_trk(fill_miss_trk),
      .fill_recall_trk(fill_recall_trk),
      .snp_done_valid(snp_done_valid),
      .snp_done_trk(snp_done_trk),
      .snp_done_from_buf(snp_done_from_buf),
      .snp_done_pass_dirty(snp_done_pass_dirty),
      .snp_done_with_data(snp_done_with_data),
      .ack_valid(ack_valid),
      .ack_trk(ack_trk),
      .resp_valid(resp_valid),
      .resp_one_left(resp_one_left),
      .ack_src(s_rsp_src[REQ_W-1:0]),
      .stash_rsp_valid(stash_rsp_valid),
      .stash_rsp_trk(stash_rsp_trk),
      .stash_rsp_pull(stash_rsp_pull),
      .stash_rsp_txn(stash_rsp_txn),
      .stash_snp_valid(evt_stash_snp),
      .stash_snp_trk(m_snp_htid[TRK_W-1:0]),
      .resp_with_data(s_rsp_with_data),
      .dat_valid(s_dat_valid),
      .dat_src(s_dat_src),
      .wrdata_done_valid(wrdata_done_valid),
      .wrdata_done_trk(wrdata_done_trk),
      .snpdata_done_valid(snpdata_done_valid),
      .snpdata_done_trk(snpdata_done_trk),
      .dat_poison(dat_poison),
      .rd_done_valid(rd_done_valid),
      .rd_done_trk(rd_done_trk),
      .rd_done_err(rd_done_err),
      .wr_done_valid(wr_done_valid),
      .wr_done_trk(wr_done_trk),
      .wr_done_err(wr_done_err),
      .rsp_sent_valid(rsp_sent_valid),
      .rsp_sent_trk(rsp_sent_trk),
      .dat_sent_valid(dat_sent_valid),
      .dat_sent_trk(dat_sent_trk),
      .exec_valid(exec_valid),
      .exec_trk(exec_trk),
      .exec_pass(exec_pass),
      .exec_pass_trk(exec_pass_trk),
      .exec_opcode(exec_opcode),
      .exec_atomic_op(exec_atomic_op),
      .exec_size(exec_size),
      .exec_offset(exec_offset),
      .exec_ready(exec_ready),
      .exec_done_valid(exec_done_valid),
      .exec_done_trk(exec_done_trk),
      .exec_done_err(exec_done_err),
      .exec_done_dirty(exec_done_dirty),
      .exec_done_failed(exec_done_failed),
      .hf_valid(hf_valid),
      .hf_type(hf_type),
      .hf_trk(hf_trk),
      .hf_trk2(hf_trk2),
      .hf_line(hf_line),
      .hf_set(hf_set),
      .hf_now(hf_now),
      .hf_queue_valid(hf_queue_valid),
      .hf_queue_set(hf_queue_set),
      .hf_grant(hf_grant),
      .wake_valid(wake_valid),
      .wake_trk(wake_trk),
      .wake_line(wake_line),
      .wake_set(wake_set),
      .wake_grant(wake_grant),
      .pipe_set_valid(pipe_set_valid),
      .issue_bank_ok(issue_bank_ok),
      .mw_valid(mw_valid),
      .mw_trk(mw_trk),
      .mw_line(mw_line),
      .mw_masked(mw_masked),
      .mw_ready(mw_ready),
      .egr2_valid(egr2_valid),
      .egr2_kind(egr2_kind),
      .egr2_trk(egr2_trk),
      .egr2_tgt(egr2_tgt),
      .egr2_txn_id(egr2_txn_id),
      .egr2_state(egr2_state),
      .egr2_ack_cnt(egr2_ack_cnt),
      .egr2_fwd(egr2_fwd),
      .egr2_err(egr2_err),
      .egr2_single(egr2_single),
      .egr2_beat(egr2_beat),
      .egr2_stash(egr2_stash),
      .egr2_ready(egr2_ready),
      .slot_clear_valid(slot_clear_valid),
      .slot_clear_trk(slot_clear_trk),
      .slot_reset_valid(slot_reset_valid),
      .slot_reset_trk(slot_reset_trk),
      .expect_wrdata(expect_wrdata),
      .expect_snpdata(expect_snpdata),
      .rc_done_valid(rc_done_valid),
      .rc_done_recall_trk(rc_done_recall_trk),
      .rc_done_miss_trk(rc_done_miss_trk),
      .retry_valid(retry_valid),
      .retry_trk(retry_trk),
      .exit_release(exit_release),
      .req_live(req_live),
      .busy_live(busy_live),
      .fill_look_trk(fill_look_trk),
      .fill_look_line(fill_look_line),
      .fill_look_set(fill_look_set),
      .retry_look_trk(retry_look_trk),
      .retry_look_line(retry_look_line),
      .retry_look_set(retry_look_set),
      .occupancy(occupancy),
      .err_valid(trk_err_valid),
      .err_class(trk_err_class),
      .err_src(trk_err_src),
      .err_line(trk_err_line),
      .evt_append(evt_append),
      .evt_handoff(evt_handoff),
      .evt_atomic_exec(evt_atomic_exec),
      .evt_line_pass(evt_line_pass)
  );

  // coherence decision at S5
  gha_dec #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .s5_valid(s5_valid),
      .s5_type(s5_type),
      .s5_trk(s5_trk),
      .s5_trk2(s5_trk2),
      .s5_line(s5_line),
      .s5_set(s5_set),
      .s5_hit(s5_hit),
      .s5_hit_way(s5_hit_way),
      .s5_presence(s5_presence),
      .s5_owner_valid(s5_owner_valid),
      .s5_owner(s5_owner),
      .s5_wildcard(s5_wildcard),
      .s5_no_good_way(s5_no_good_way),
      .s5_way_valid(s5_way_valid),
      .s5_way(s5_way),
      .s5_way_free(s5_way_free),
      .s5_victim_line(s5_victim_line),
      .s5_victim_presence(s5_victim_presence),
      .s5_victim_owner_valid(s5_victim_owner_valid),
      .s5_victim_owner(s5_victim_owner),
      .s5_victim_busy(s5_victim_busy),
      .s5_walk_found(s5_walk_found),
      .s5_walk_way(s5_walk_way),
      .s5_walk_line(s5_walk_line),
      .s5_a_kind_recall(s5_a_kind_recall),
      .s5_a_opcode(s5_a_opcode),
      .s5_a_src(s5_a_src),
      .s5_a_txn_id(s5_a_txn_id),
      .s5_a_way_valid(s5_a_way_valid),
      .s5_a_way(s5_a_way),
      .s5_a_from_buf(s5_a_from_buf),
      .s5_a_pass_dirty(s5_a_pass_dirty),
      .s5_a_rd_issued(s5_a_rd_issued),
      .s5_a_wildcard_done(s5_a_wildcard_done),
      .s5_a_malformed(s5_a_malformed),
      .s5_a_stash(s5_a_stash),
      .s5_a_stash_tgt(s5_a_stash_tgt),
      .s5_a_stash_live(s5_a_stash_live),
      .s5_a_stash_pulled(s5_a_stash_pulled),
      .s5_a_stash_grant_e(s5_a_stash_grant_e),
      .s5_a_miss_trk(s5_a_miss_trk),
      .s5_a_recall_trk(s5_a_recall_trk),
      .s5_b_opcode(s5_b_opcode),
      .s5_b_src(s5_b_src),
      .s5_b_txn_id(s5_b_txn_id),
      .s5_b_rd_issued(s5_b_rd_issued),
      .s5_b_wildcard_done(s5_b_wildcard_done),
      .s5_b_stash(s5_b_stash),
      .s5_b_stash_tgt(s5_b_stash_tgt),
      .s5_set_retry_wait(s5_set_retry_wait),
      .s5_b_kind_recall(s5_b_kind_recall),
      .s5_b_way(s5_b_way),
      .rc_avail(rc_avail),
      .rc_trk(rc_trk),
      .online(dec_online),
      .exiting(exiting),
      .force_bcast(s5_force_bcast),
      .stash_en(s5_stash_en),
      .wr_en(wr_en),
      .wr_way(wr_way),
      .wr_valid(wr_valid),
      .wr_presence(wr_presence),
      .wr_owner_valid(wr_owner_valid),
      .wr_owner(wr_owner),
      .upd_valid(upd_valid),
      .upd_trk(upd_trk),
      .upd_way_valid(upd_way_valid),
      .upd_way(upd_way),
      .upd_ack_pend(upd_ack_pend),
      .upd_wrdata_pend(upd_wrdata_pend),
      .upd_rd_issued(upd_rd_issued),
      .upd_snp_pend(upd_snp_pend),
      .upd_final_pend(upd_final_pend),
      .upd_fill_pend(upd_fill_pend),
      .upd_retry_pend(upd_retry_pend),
      .upd_wildcard(upd_wildcard),
      .upd_comp_deferred(upd_comp_deferred),
      .upd_compdata(upd_compdata),
      .upd_dat_state(upd_dat_state),
      .upd_ack_cnt(upd_ack_cnt),
      .upd_err(upd_err),
      .upd_fwd(upd_fwd),
      .upd_rsp_now(upd_rsp_now),
      .upd_done_now(upd_done_now),
      .upd_stash_go(upd_stash_go),
      .upd_stash_grant_e(upd_stash_grant_e),
      .head_done_valid(head_done_valid),
      .head_done_trk(head_done_trk),
      .rc_alloc(rc_alloc),
      .rc_line(rc_line),
      .rc_set(rc_set),
      .rc_way(rc_way),
      .rc_miss_trk(rc_miss_trk),
      .rc_snp_sent(rc_snp_sent),
      .rc_chain(rc_chain),
      .rc_walk(rc_walk),
      .rc_walk_src(rc_walk_src),
      .fill_done_valid(fill_done_valid),
      .fill_miss_trk(fill_miss_trk),
      .fill_recall_trk(fill_recall_trk),
      .sj_valid(sj_valid),
      .sj_trk(sj_trk),
      .sj_line(sj_line),
      .sj_req(sj_req),
      .sj_req_txn(sj_req_txn),
      .sj_fwd_valid(sj_fwd_valid),
      .sj_fwd_opcode(sj_fwd_opcode),
      .sj_fwd_tgt(sj_fwd_tgt),
      .sj_inv_mask(sj_inv_mask),
      .sj_inv_opcode(sj_inv_opcode),
      .sj_ack_to_req(sj_ack_to_req),
      .sj_home_cnt(sj_home_cnt),
      .ss_valid(ss_valid),
      .ss_trk(ss_trk),
      .ss_line(ss_line),
      .ss_tgt(ss_tgt),
      .ss_opcode(ss_opcode),
      .ss_after_job(ss_after_job),
      .ar_valid(ar_valid),
      .ar_trk(ar_trk),
      .ar_line(ar_line),
      .egr1_valid(egr1_valid),
      .egr1_kind(egr1_kind),
      .egr1_trk(egr1_trk),
      .egr1_tgt(egr1_tgt),
      .egr1_txn_id(egr1_txn_id),
      .egr1_state(egr1_state),
      .egr1_ack_cnt(egr1_ack_cnt),
      .egr1_fwd(egr1_fwd),
      .egr1_err(egr1_err),
      .err_valid(dec_err_valid),
      .err_class(dec_err_class),
      .err_src(dec_err_src),
      .err_line(dec_err_line),
      .evt_stash_drop(evt_stash_drop)
  );

  // snoop fan-out and response gather
  gha_snp #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK)
  ) u_snp (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .online(online),
      .sj_valid(sj_valid),
      .sj_trk(sj_trk),
      .sj_line(sj_line),
      .sj_req(sj_req),
      .sj_req_txn(sj_req_txn),
      .sj_fwd_valid(sj_fwd_valid),
      .sj_fwd_opcode(sj_fwd_opcode),
      .sj_fwd_tgt(sj_fwd_tgt),
      .sj_inv_mask(sj_inv_mask),
      .sj_inv_opcode(sj_inv_opcode),
      .sj_ack_to_req(sj_ack_to_req),
      .sj_home_cnt(sj_home_cnt),
      .ss_valid(ss_valid),
      .ss_trk(ss_trk),
      .ss_line(ss_line),
      .ss_tgt(ss_tgt),
      .ss_opcode(ss_opcode),
      .ss_after_job(ss_after_job),
      .m_snp_valid(m_snp_valid),
      .m_snp_opcode(m_snp_opcode),
      .m_snp_tgt(m_snp_tgt),
      .m_snp_htid(m_snp_htid),
      .m_snp_addr(m_snp_addr),
      .m_snp_fwd_id(m_snp_fwd_id),
      .m_snp_fwd_txn_id(m_snp_fwd_txn_id),
      .m_snp_ack_to_req(m_snp_ack_to_req),
      .m_snp_crd_rtn(m_snp_crd_rtn),
      .s_rsp_valid(s_rsp_valid),
      .s_rsp_opcode(s_rsp_opcode),
      .s_rsp_src(s_rsp_src),
      .s_rsp_htid(s_rsp_htid),
      .s_rsp_state(s_rsp_state),
      .s_rsp_with_data(s_rsp_with_data),
      .s_rsp_pass_dirty(s_rsp_pass_dirty),
      .s_rsp_from_buf(s_rsp_from_buf),
      .s_rsp_txn_id(s_rsp_txn_id),
      .s_rsp_crd_rtn(s_rsp_crd_rtn),
      .snp_done_valid(snp_done_valid),
      .snp_done_trk(snp_done_trk),
      .snp_done_from_buf(snp_done_from_buf),
      .snp_done_pass_dirty(snp_done_pass_dirty),
      .snp_done_with_data(snp_done_with_data),
      .ack_valid(ack_valid),
      .ack_trk(ack_trk),
      .resp_valid(resp_valid),
      .resp_one_left(resp_one_left),
      .stash_rsp_valid(stash_rsp_valid),
      .stash_rsp_trk(stash_rsp_trk),
      .stash_rsp_pull(stash_rsp_pull),
      .stash_rsp_txn(stash_rsp_txn),
      .err_valid(snp_err_valid),
      .err_class(snp_err_class),
      .err_src(snp_err_src),
      .err_line(snp_err_line),
      .evt_snp_sent(evt_snp_sent),
      .evt_snp_resp(evt_snp_resp),
      .evt_fwd(evt_fwd),
      .evt_stash_snp(evt_stash_snp),
      .evt_stash_pull(evt_stash_pull),
      .evt_stash_decline(evt_stash_decline),
      .queue_depth(snp_flits_waiting)
  );

  // recall, fill and retry ops, domain entry
  gha_bie #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK),
      .SF_SETS(SF_SETS)
  ) u_bie (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .rc_done_valid(rc_done_valid),
      .rc_done_recall_trk(rc_done_recall_trk),
      .rc_done_miss_trk(rc_done_miss_trk),
      .retry_valid(retry_valid),
      .retry_trk(retry_trk),
      .fill_look_trk(fill_look_trk),
      .fill_look_line(fill_look_line),
      .fill_look_set(fill_look_set),
      .retry_look_trk(retry_look_trk),
      .retry_look_line(retry_look_line),
      .retry_look_set(retry_look_set),
      .rc_avail(rc_avail),
      .bi_valid(bi_valid),
      .bi_type(bi_type),
      .bi_trk(bi_trk),
      .bi_trk2(bi_trk2),
      .bi_line(bi_line),
      .bi_set(bi_set),
      .bi_grant(bi_grant),
      .dom_req(dom_req),
      .exit_done(exit_done),
      .dom_ack(dom_ack),
      .online(online),
      .credit_grant(credit_grant)
  );

  // domain exit walk
  wire [N_REQ-1:0] wr_bits = (s5_valid && wr_en && wr_valid) ? wr_presence : {N_REQ{1'b0}};

  gha_bie_walk #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .exit_accept(exit_accept),
      .exit_src(exit_src),
      .req_pending(req_pending),
      .req_live(req_live),
      .busy_live(busy_live),
      .walk_valid(walk_valid),
      .walk_set(walk_set),
      .walk_req(walk_req),
      .walk_cursor(walk_cursor),
      .walk_grant(walk_grant),
      .s5_walk(s5_valid && (s5_type == `GHA_OP_WALK)),
      .s5_set(s5_set),
      .s5_walk_found(s5_walk_found),
      .s5_walk_wild(s5_walk_wild),
      .s5_walk_more(s5_walk_more),
      .s5_walk_way(s5_walk_way),
      .rc_avail(rc_avail),
      .wr_bits(wr_bits),
      .exiting(exiting),
      .quiet(quiet),
      .exit_release(exit_release),
      .exit_done(exit_done)
  );

  // A malformed atomic takes no data, so it is allocated as a plain request.
  wire alloc_atomic = (s2_opcode >= `GHA_REQ_ATOMIC_STORE) &&
      (s2_opcode <= `GHA_REQ_ATOMIC_COMPARE) && !s2_malformed;

  // The decision may still drop this stash, and then no R beat comes for the slot.
  wire alloc_stash = (s2_opcode == `GHA_REQ_WRITE_UNIQUE_PTL) && s2_stash;

  // data buffer and partial-write merge
  gha_dbuf #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK)
  ) u_dbuf (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .s_dat_valid(s_dat_valid),
      .s_dat_opcode(s_dat_opcode),
      .s_dat_src(s_dat_src),
      .s_dat_htid(s_dat_htid),
      .s_dat_beat(s_dat_beat),
      .s_dat_data(s_dat_data),
      .s_dat_be(s_dat_be),
      .s_dat_poison(s_dat_poison),
      .s_dat_crd_rtn(s_dat_crd_rtn),
      .r_wr_valid(r_wr_valid),
      .r_wr_trk(r_wr_trk),
      .r_wr_beat(r_wr_beat),
      .r_wr_data(r_wr_data),
      .r_wr_poison(r_wr_poison),
      .r_wr_ready(r_wr_ready),
      .alloc_valid(s2_valid && (s2_type == `GHA_OP_NEW)),
      .alloc_trk(s2_alloc_trk),
      .alloc_partial(s2_opcode == `GHA_REQ_WRITE_UNIQUE_PTL),
      .alloc_atomic(alloc_atomic),
      .alloc_stash(alloc_stash),
      .slot_clear_valid(slot_clear_valid),
      .slot_clear_trk(slot_clear_trk),
      .slot_reset_valid(slot_reset_valid),
      .slot_reset_trk(slot_reset_trk),
      .expect_wrdata(expect_wrdata),
      .expect_snpdata(expect_snpdata),
      .wrdata_done_valid(wrdata_done_valid),
      .wrdata_done_trk(wrdata_done_trk),
      .snpdata_done_valid(snpdata_done_valid),
      .snpdata_done_trk(snpdata_done_trk),
      .dat_poison(dat_poison),
      .rda_valid(rda_valid),
      .rda_trk(rda_trk),
      .rda_beat(rda_beat),
      .rda_ready(rda_ready),
      .rda_data(rda_data),
      .rda_poison(rda_poison),
      .rda_poison_any(rda_poison_any),
      .rda_data_valid(rda_data_valid),
      .rdb_valid(rdb_valid),
      .rdb_trk(rdb_trk),
      .rdb_beat(rdb_beat),
      .rdb_ready(rdb_ready),
      .rdb_data(rdb_data),
      .rdb_strb(rdb_strb),
      .rdb_data_valid(rdb_data_valid),
      .ex_valid(exec_valid),
      .ex_ready(exec_ready),
      .ex_trk(exec_trk),
      .ex_opcode(exec_opcode),
      .ex_atomic_op(exec_atomic_op),
      .ex_size(exec_size),
      .ex_offset(exec_offset),
      .ex_keep(1'b0),
      .ex_pass(exec_pass),
      .ex_pass_trk(exec_pass_trk),
      .ex_done_valid(exec_done_valid),
      .ex_done_trk(exec_done_trk),
      .ex_done_err(exec_done_err),
      .ex_done_dirty(exec_done_dirty),
      .ex_done_failed(exec_done_failed),
      .err_valid(dbuf_err_valid),
      .err_class(dbuf_err_class),
      .err_src(dbuf_err_src),
      .err_line(dbuf_err_line)
  );

  // AXI4 memory master
  gha_axi #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK),
      .N_RD(N_RD)
  ) u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .ar_valid(ar_valid),
      .ar_trk(ar_trk),
      .ar_line(ar_line),
      .mw_valid(mw_valid),
      .mw_trk(mw_trk),
      .mw_line(mw_line),
      .mw_masked(mw_masked),
      .mw_ready(mw_ready),
      .alloc_valid(s2_valid && (s2_type == `GHA_OP_NEW)),
      .alloc_trk(s2_alloc_trk),
      .alloc_src(s2_src),
      .recall_valid(rc_alloc),
      .recall_trk(rc_trk),
      .recall_src(rc_walk ? rc_walk_src : {REQ_W{1'b0}}),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .r_wr_valid(r_wr_valid),
      .r_wr_trk(r_wr_trk),
      .r_wr_beat(r_wr_beat),
      .r_wr_data(r_wr_data),
      .r_wr_poison(r_wr_poison),
      .r_wr_ready(r_wr_ready),
      .rd_done_valid(rd_done_valid),
      .rd_done_trk(rd_done_trk),
      .rd_done_err(rd_done_err),
      .wr_done_valid(wr_done_valid),
      .wr_done_trk(wr_done_trk),
      .wr_done_err(wr_done_err),
      .rdb_valid(rdb_valid),
      .rdb_trk(rdb_trk),
      .rdb_beat(rdb_beat),
      .rdb_ready(rdb_ready),
      .rdb_data(rdb_data),
      .rdb_strb(rdb_strb),
      .rdb_data_valid(rdb_data_valid),
      .rd_inflight(rd_inflight),
      .err_valid(axi_err_valid),
      .err_class(axi_err_class),
      .err_src(axi_err_src),
      .err_line(axi_err_line),
      .err_wr_valid(axi_wr_err_valid),
      .err_wr_class(axi_wr_err_class),
      .err_wr_src(axi_wr_err_src),
      .err_wr_line(axi_wr_err_line),
      .evt_ar(evt_ar),
      .evt_r_beat(evt_r_beat),
      .evt_aw(evt_aw),
      .evt_b(evt_b)
  );

  // response and completion egress
  gha_egr #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK)
  ) u_egr (
      .clk(clk),
      .rst_n(rst_n),
      .egr1_valid(egr1_valid),
      .egr1_kind(egr1_kind),
      .egr1_trk(egr1_trk),
      .egr1_tgt(egr1_tgt),
      .egr1_txn_id(egr1_txn_id),
      .egr1_state(egr1_state),
      .egr1_ack_cnt(egr1_ack_cnt),
      .egr1_fwd(egr1_fwd),
      .egr1_err(egr1_err),
      .egr2_valid(egr2_valid),
      .egr2_kind(egr2_kind),
      .egr2_trk(egr2_trk),
      .egr2_tgt(egr2_tgt),
      .egr2_txn_id(egr2_txn_id),
      .egr2_state(egr2_state),
      .egr2_ack_cnt(egr2_ack_cnt),
      .egr2_fwd(egr2_fwd),
      .egr2_err(egr2_err),
      .egr2_single(egr2_single),
      .egr2_beat(egr2_beat),
      .egr2_stash(egr2_stash),
      .egr2_ready(egr2_ready),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_opcode(m_rsp_opcode),
      .m_rsp_tgt(m_rsp_tgt),
      .m_rsp_txn_id(m_rsp_txn_id),
      .m_rsp_htid(m_rsp_htid),
      .m_rsp_state(m_rsp_state),
      .m_rsp_ack_cnt(m_rsp_ack_cnt),
      .m_rsp_fwd(m_rsp_fwd),
      .m_rsp_err(m_rsp_err),
      .m_rsp_crd_rtn(m_rsp_crd_rtn),
      .m_dat_valid(m_dat_valid),
      .m_dat_opcode(m_dat_opcode),
      .m_dat_tgt(m_dat_tgt),
      .m_dat_txn_id(m_dat_txn_id),
      .m_dat_htid(m_dat_htid),
      .m_dat_beat(m_dat_beat),
      .m_dat_data(m_dat_data),
      .m_dat_poison(m_dat_poison),
      .m_dat_state(m_dat_state),
      .m_dat_ack_cnt(m_dat_ack_cnt),
      .m_dat_err(m_dat_err),
      .m_dat_crd_rtn(m_dat_crd_rtn),
      .rda_valid(rda_valid),
      .rda_trk(rda_trk),
      .rda_beat(rda_beat),
      .rda_ready(rda_ready),
      .rda_data(rda_data),
      .rda_poison(rda_poison),
      .rda_poison_any(rda_poison_any),
      .rda_data_valid(rda_data_valid),
      .rsp_sent_valid(rsp_sent_valid),
      .rsp_sent_trk(rsp_sent_trk),
      .dat_sent_valid(dat_sent_valid),
      .dat_sent_trk(dat_sent_trk),
      .queue_depth(egr_depth),
      .evt_rsp_sent(evt_rsp_sent),
      .evt_dat_sent(evt_dat_sent),
      .evt_comp_stale(evt_comp_stale)
  );

  // event counters and high-water marks
  wire [16*`GHA_EVT_W-1:0] evc_sel;
  wire evc_freeze;
  wire evc_clear;
  wire [16*48-1:0] evc_values;
  wire hwm_clear;
  wire [TRK_W:0] hwm_occupancy;
  wire [RD_CNT_W-1:0] hwm_rd_inflight;
  wire [TRK_W:0] hwm_snp_queue;
  wire [TRK_W+1:0] hwm_egr_queue;

  gha_evc #(
      .N_TRK(N_TRK),
      .N_RD(N_RD)
  ) u_evc (
      .clk(clk),
      .rst_n(rst_n),
      .events(evc_events),
      .evc_sel(evc_sel),
      .evc_freeze(evc_freeze),
      .evc_clear(evc_clear),
      .evc_values(evc_values),
      .occupancy(occupancy),
      .rd_inflight(rd_inflight),
      .snp_queue_depth(snp_queue_depth),
      .egr_queue_depth(egr_queue_depth),
      .hwm_clear(hwm_clear),
      .hwm_occupancy(hwm_occupancy),
      .hwm_rd_inflight(hwm_rd_inflight),
      .hwm_snp_queue(hwm_snp_queue),
      .hwm_egr_queue(hwm_egr_queue)
  );

  // debug unit register port and interrupt sources
  wire dbg_reg_read;
  wire dbg_reg_write;
  wire [8:0] dbg_reg_addr;
  wire [31:0] dbg_reg_wdata;
  wire [3:0] dbg_reg_strb;
  wire [31:0] dbg_reg_rdata;
  wire dbg_reg_mapped;
  wire dbg_int_trigger;
  wire dbg_int_fail;
  wire dbg_int_done;

  // APB4 registers, error log and overrides
  gha_regs #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK),
      .N_RD(N_RD),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS),
      .ERR_SOURCES(ERR_SOURCES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .sweep_last(sweep_last),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .err_records(err_records),
      .ecc_corr_valid(ecc_corr_valid),
      .ecc_uncorr_valid(ecc_uncorr_valid),
      .ecc_set(ecc_set),
      .ecc_way(ecc_way),
      .ecc_syndrome(ecc_syndrome),
      .online(online),
      .exiting(exiting),
      .way_disable(way_disable),
      .force_bcast(force_bcast),
      .throttle_en(throttle_en),
      .throttle_req(throttle_req),
      .throttle_limit(throttle_limit),
      .age_limit(age_limit),
      .stash_en(stash_en),
      .inj_arm(inj_arm),
      .inj_double(inj_double),
      .inj_set(inj_set),
      .inj_way(inj_way),
      .inj_done(inj_done),
      .evc_sel(evc_sel),
      .evc_freeze(evc_freeze),
      .evc_clear(evc_clear),
      .evc_values(evc_values),
      .hwm_clear(hwm_clear),
      .hwm_occupancy(hwm_occupancy),
      .hwm_rd_inflight(hwm_rd_inflight),
      .hwm_snp_queue(hwm_snp_queue),
      .hwm_egr_queue(hwm_egr_queue),
      .dbg_reg_read(dbg_reg_read),
      .dbg_reg_write(dbg_reg_write),
      .dbg_reg_addr(dbg_reg_addr),
      .dbg_reg_wdata(dbg_reg_wdata),
      .dbg_reg_strb(dbg_reg_strb),
      .dbg_reg_rdata(dbg_reg_rdata),
      .dbg_reg_mapped(dbg_reg_mapped),
      .dbg_int_trigger(dbg_int_trigger),
      .dbg_int_fail(dbg_int_fail),
      .dbg_int_done(dbg_int_done)
  );

  // debug probe, trigger and trace
  gha_dbg #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK),
      .SF_WAYS(SF_WAYS)
  ) u_dbg (
      .clk(clk),
      .rst_n(rst_n),
      .dbg_reg_read(dbg_reg_read),
      .dbg_reg_write(dbg_reg_write),
      .dbg_reg_addr(dbg_reg_addr),
      .dbg_reg_wdata(dbg_reg_wdata),
      .dbg_reg_strb(dbg_reg_strb),
      .dbg_reg_rdata(dbg_reg_rdata),
      .dbg_reg_mapped(dbg_reg_mapped),
      .int_trigger(dbg_int_trigger),
      .int_fail(dbg_int_fail),
      .int_done(dbg_int_done),
      .s_req_valid(s_req_valid),
      .s_req_opcode(s_req_opcode),
      .s_req_src(s_req_src),
      .s_req_qos(s_req_qos),
      .s_req_line(s_req_addr[`GHA_ADDR_W-1:`GHA_OFFSET_W]),
      .s_req_stash_valid(s_req_stash_valid),
      .s_req_stash_tgt(s_req_stash_tgt),
      .m_snp_valid(m_snp_valid),
      .m_snp_opcode(m_snp_opcode),
      .m_snp_tgt(m_snp_tgt),
      .m_snp_htid(m_snp_htid),
      .m_snp_line(m_snp_addr[`GHA_ADDR_W-1:`GHA_OFFSET_W]),
      .m_snp_fwd_id(m_snp_fwd_id),
      .m_snp_ack_to_req(m_snp_ack_to_req),
      .s_rsp_valid(s_rsp_valid),
      .s_rsp_opcode(s_rsp_opcode),
      .s_rsp_src(s_rsp_src),
      .s_rsp_htid(s_rsp_htid),
      .s_rsp_state(s_rsp_state),
      .s_rsp_with_data(s_rsp_with_data),
      .s_rsp_pass_dirty(s_rsp_pass_dirty),
      .s_rsp_from_buf(s_rsp_from_buf),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_opcode(m_rsp_opcode),
      .m_rsp_tgt(m_rsp_tgt),
      .m_rsp_htid(m_rsp_htid),
      .m_rsp_state(m_rsp_state),
      .m_rsp_fwd(m_rsp_fwd),
      .m_rsp_err(m_rsp_err),
      .s_dat_valid(s_dat_valid),
      .s_dat_opcode(s_dat_opcode),
      .s_dat_src(s_dat_src),
      .s_dat_htid(s_dat_htid),
      .s_dat_beat(s_dat_beat),
      .s_dat_poison(s_dat_poison),
      .m_dat_valid(m_dat_valid),
      .m_dat_opcode(m_dat_opcode),
      .m_dat_tgt(m_dat_tgt),
      .m_dat_htid(m_dat_htid),
      .m_dat_beat(m_dat_beat),
      .m_dat_poison(m_dat_poison),
      .m_dat_state(m_dat_state),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_ar_line(m_axi_araddr[`GHA_ADDR_W-1:`GHA_OFFSET_W]),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_aw_line(m_axi_awaddr[`GHA_ADDR_W-1:`GHA_OFFSET_W]),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .new_grant(new_grant),
      .new_src(new_src),
      .new_line(new_line),
      .hf_grant(hf_grant),
      .hf_type(hf_type),
      .hf_trk(hf_trk),
      .hf_line(hf_line),
      .wake_grant(wake_grant),
      .wake_trk(wake_trk),
      .wake_line(wake_line),
      .bi_grant(bi_grant),
      .bi_type(bi_type),
      .bi_trk(bi_trk),
      .bi_line(bi_line),
      .s2_valid(s2_valid),
      .s2_type(s2_type),
      .s2_alloc_trk(s2_alloc_trk),
      .s2_opcode(s2_opcode),
      .s2_src(s2_src),
      .s2_line(s2_line),
      .s3_chained(s3_chained),
      .rc_alloc(rc_alloc),
      .rc_trk(rc_trk),
      .free_valid(slot_clear_valid),
      .free_trk(slot_clear_trk),
      .s5_valid(s5_valid),
      .s5_type(s5_type),
      .s5_trk(s5_trk),
      .s5_line(s5_line),
      .s5_hit(s5_hit),
      .s5_hit_way(s5_hit_way),
      .s5_way_valid(s5_way_valid),
      .s5_way(s5_way),
      .s5_a_opcode(s5_a_opcode),
      .s5_a_src(s5_a_src),
      .s5_b_opcode(s5_b_opcode),
      .s5_b_src(s5_b_src),
      .ecc_corr_valid(ecc_corr_valid),
      .ecc_uncorr_valid(ecc_uncorr_valid),
      .upd_valid(upd_valid),
      .upd_trk(upd_trk),
      .sj_valid(sj_valid),
      .ar_valid(ar_valid),
      .events(events)
  );

endmodule

// Debug probe network
//
// Every observed net is registered once into a tap flop, and the probe groups are formed from the
// taps in the next cycle. Each lane picks its group through a two-level multiplexer tree with a
// register after each level, so the lanes hold the sample of cycle t in cycle t + 3. The two
// trigger events take a matching path and leave in step with the lanes.
`include "gha_defs.vh"

module gha_dbg_probe #(
    parameter N_REQ   = 16,
    parameter N_TRK   = 128,
    parameter SF_WAYS = 16
) (
    input wire clk,
    input wire rst_n,

    // lane and event selects
    input wire [`GHA_DBG_LANES*`GHA_DBG_GROUP_W-1:0] lane_sel,
    input wire [2*`GHA_EVT_W-1:0] evt_sel,

    // request class
    input wire s_req_valid,
    input wire [`GHA_REQ_OP_W-1:0] s_req_opcode,
    input wire [`GHA_NODE_W-1:0] s_req_src,
    input wire [`GHA_QOS_W-1:0] s_req_qos,
    input wire [`GHA_LINE_W-1:0] s_req_line,
    input wire s_req_stash_valid,
    input wire [`GHA_NODE_W-1:0] s_req_stash_tgt,

    // snoop class
    input wire m_snp_valid,
    input wire [`GHA_SNP_OP_W-1:0] m_snp_opcode,
    input wire [`GHA_NODE_W-1:0] m_snp_tgt,
    input wire [`GHA_HTID_W-1:0] m_snp_htid,
    input wire [`GHA_LINE_W-1:0] m_snp_line,
    input wire [`GHA_NODE_W-1:0] m_snp_fwd_id,
    input wire m_snp_ack_to_req,

    // response class
    input wire s_rsp_valid,
    input wire [`GHA_RSP_OP_W-1:0] s_rsp_opcode,
    input wire [`GHA_NODE_W-1:0] s_rsp_src,
    input wire [`GHA_HTID_W-1:0] s_rsp_htid,
    input wire [`GHA_STATE_W-1:0] s_rsp_state,
    input wire s_rsp_with_data,
    input wire s_rsp_pass_dirty,
    input wire s_rsp_from_buf,
    input wire m_rsp_valid,
    input wire [`GHA_RSP_OP_W-1:0] m_rsp_opcode,
    input wire [`GHA_NODE_W-1:0] m_rsp_tgt,
    input wire [`GHA_HTID_W-1:0] m_rsp_htid,
    input wire [`GHA_STATE_W-1:0] m_rsp_state,
    input wire m_rsp_fwd,
    input wire [`GHA_ERR_W-1:0] m_rsp_err,

    // data class
    input wire s_dat_valid,
    input wire [`GHA_DAT_OP_W-1:0] s_dat_opcode,
    input wire [`GHA_NODE_W-1:0] s_dat_src,
    input wire [`GHA_HTID_W-1:0] s_dat_htid,
    input wire s_dat_beat,
    input wire s_dat_poison,
    input wire m_dat_valid,
    input wire [`GHA_DAT_OP_W-1:0] m_dat_opcode,
    input wire [`GHA_NODE_W-1:0] m_dat_tgt,
    input wire [`GHA_HTID_W-1:0] m_dat_htid,
    input wire m_dat_beat,
    input wire m_dat_poison,
    input wire [`GHA_STATE_W-1:0] m_dat_state,

    // AXI handshakes
    input wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`GHA_HTID_W-1:0] m_axi_arid,
    input wire [`GHA_LINE_W-1:0] m_axi_ar_line,
    input wire m_axi_rvalid,
    input wire m_axi_rready,
    input wire [`GHA_HTID_W-1:0] m_axi_rid,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_awvalid,
    input wire m_axi_awready,
    input wire [`GHA_HTID_W-1:0] m_axi_awid,
    input wire [`GHA_LINE_W-1:0] m_axi_aw_line,
    input wire m_axi_bvalid,
    input wire m_axi_bready,
    input wire [`GHA_HTID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,

    // S1 issue
    input wire new_grant,
    input wire [$clog2(N_REQ)-1:0] new_src,
    input wire [`GHA_LINE_W-1:0] new_line,
    input wire hf_grant,
    input wire [`GHA_OP_TYPE_W-1:0] hf_type,
    input wire [$clog2(N_TRK)-1:0] hf_trk,
    input wire [`GHA_LINE_W-1:0] hf_line,
    input wire wake_grant,
    input wire [$clog2(N_TRK)-1:0] wake_trk,
    input wire [`GHA_LINE_W-1:0] wake_line,
    input wire bi_grant,
    input wire [`GHA_OP_TYPE_W-1:0] bi_type,
    input wire [$clog2(N_TRK)-1:0] bi_trk,
    input wire [`GHA_LINE_W-1:0] bi_line,

    // tracker allocation and free
    input wire s2_valid,
    input wire [`GHA_OP_TYPE_W-1:0] s2_type,
    input wire [$clog2(N_TRK)-1:0] s2_alloc_trk,
    input wire [`GHA_REQ_OP_W-1:0] s2_opcode,
    input wire [$clog2(N_REQ)-1:0] s2_src,
    input wire [`GHA_LINE_W-1:0] s2_line,
    input wire s3_chained,
    input wire rc_alloc,
    input wire [$clog2(N_TRK)-1:0] rc_trk,
    input wire free_valid,
    input wire [$clog2(N_TRK)-1:0] free_trk,

    // S5 record and decision
    input wire s5_valid,
    input wire [`GHA_OP_TYPE_W-1:0] s5_type,
    input wire [$clog2(N_TRK)-1:0] s5_trk,
    input wire [`GHA_LINE_W-1:0] s5_line,
    input wire s5_hit,
    input wire [$clog2(SF_WAYS)-1:0] s5_hit_way,
    input wire s5_way_valid,
    input wire [$clog2(SF_WAYS)-1:0] s5_way,
    input wire [`GHA_REQ_OP_W-1:0] s5_a_opcode,
    input wire [$clog2(N_REQ)-1:0] s5_a_src,
    input wire [`GHA_REQ_OP_W-1:0] s5_b_opcode,
    input wire [$clog2(N_REQ)-1:0] s5_b_src,
    input wire ecc_corr_valid,
    input wire ecc_uncorr_valid,
    input wire upd_valid,
    input wire [$clog2(N_TRK)-1:0] upd_trk,
    input wire sj_valid,
    input wire ar_valid,

    // event vector of the event counters
    input wire [`GHA_EVT_NUM-1:0] events,

    // lanes and events of the sample of cycle t, in cycle t + 3
    output wire [`GHA_DBG_LANES*`GHA_DBG_LANE_W-1:0] lanes,
    output wire [1:0] lane_events
);

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam LINE_W = `GHA_LINE_W;
  localparam LANE_W = `GHA_DBG_LANE_W;
  localparam LANES = `GHA_DBG_LANES;
  localparam GROUPS = 16;
  localparam QUADS = 4;
  localparam NODE_W = `GHA_NODE_W;
  localparam HTID_W = `GHA_HTID_W;
  localparam OPC_W = `GHA_REQ_OP_W;
  localparam LANE_OPC_W = `GHA_LANE_OPCODE_W;
  localparam TYPE_W = `GHA_OP_TYPE_W;
  localparam EVT_W = `GHA_EVT_W;
  localparam EVT_NUM = `GHA_EVT_NUM;
  localparam EVT_SPACE = 1 << EVT_W;

  // lane header fields sized by the build
  localparam NODE_LSB = 5;
  localparam HTID_LSB = 9;
  localparam WAY_LSB = 59;

  // A recall tracker shows as a CleanInvalid. Lanes carry bits 3:0 of a request opcode.
  localparam [OPC_W-1:0] RECALL_OPCODE = `GHA_REQ_CLEAN_INVALID;

  // Events that arrive here one cycle after they happen. The rest arrive in their own cycle and
  // take one more flop here. The stash answers come from the same gather register as SNP_RESP,
  // while the stash snoop leaves with SNP_SENT and the drop is a decision output like RECALL.
  localparam [EVT_NUM-1:0] EVT_LATE = (1 << `GHA_EVT_REQ_ACCEPT) | (1 << `GHA_EVT_OP_ISSUE) |
      (1 << `GHA_EVT_SF_HIT) | (1 << `GHA_EVT_SF_MISS) | (1 << `GHA_EVT_SF_VICTIM) |
      (1 << `GHA_EVT_SNP_RESP) | (1 << `GHA_EVT_AXI_AR) | (1 << `GHA_EVT_AXI_R_BEAT) |
      (1 << `GHA_EVT_AXI_AW) | (1 << `GHA_EVT_AXI_B) | (1 << `GHA_EVT_ECC_CORRECTED) |
      (1 << `GHA_EVT_ECC_UNCORRECTABLE) | (1 << `GHA_EVT_BANK_BLOCK) | (1 << `GHA_EVT_ATOMIC_EXEC) |
      (1 << `GHA_EVT_LINE_PASS) | (1 << `GHA_EVT_STASH_PULL) | (1 << `GHA_EVT_STASH_DECLINE);

  // port taps
  reg req_valid_tap;
  reg [OPC_W-1:0] req_opcode_tap;
  reg [NODE_W-1:0] req_src_tap;
  reg [`GHA_QOS_W-1:0] req_qos_tap;
  reg [LINE_W-1:0] req_line_tap;
  reg req_stash_valid_tap;
  reg [NODE_W-1:0] req_stash_tgt_tap;

  reg snp_valid_tap;
  reg [`GHA_SNP_OP_W-1:0] snp_opcode_tap;
  reg [NODE_W-1:0] snp_tgt_tap;
  reg [HTID_W-1:0] snp_htid_tap;
  reg [LINE_W-1:0] snp_line_tap;
  reg [NODE_W-1:0] snp_fwd_id_tap;
  reg snp_ack_to_req_tap;

  reg rsp_in_valid_tap;
  reg [`GHA_RSP_OP_W-1:0] rsp_in_opcode_tap;
  reg [NODE_W-1:0] rsp_in_src_tap;
  reg [HTID_W-1:0] rsp_in_htid_tap;
  reg [`GHA_STATE_W-1:0] rsp_in_state_tap;
  reg rsp_in_with_data_tap;
  reg rsp_in_pass_dirty_tap;
  reg rsp_in_from_buf_tap;

  reg rsp_out_valid_tap;
  reg [`GHA_RSP_OP_W-1:0] rsp_out_opcode_tap;
  reg [NODE_W-1:0] rsp_out_tgt_tap;
  reg [HTID_W-1:0] rsp_out_htid_tap;
  reg [`GHA_STATE_W-1:0] rsp_out_state_tap;
  reg rsp_out_fwd_tap;
  reg [`GHA_ERR_W-1:0] rsp_out_err_tap;

  reg dat_in_valid_tap;
  reg [`GHA_DAT_OP_W-1:0] dat_in_opcode_tap;
  reg [NODE_W-1:0] dat_in_src_tap;
  reg [HTID_W-1:0] dat_in_htid_tap;
  reg dat_in_beat_tap;
  reg dat_in_poison_tap;

  reg dat_out_valid_tap;
  reg [`GHA_DAT_OP_W-1:0] dat_out_opcode_tap;
  reg [NODE_W-1:0] dat_out_tgt_tap;
  reg [HTID_W-1:0] dat_out_htid_tap;
  reg dat_out_beat_tap;
  reg dat_out_poison_tap;
  reg [`GHA_STATE_W-1:0] dat_out_state_tap;

  reg arvalid_tap;
  reg arready_tap;
  reg [HTID_W-1:0] arid_tap;
  reg [LINE_W-1:0] ar_line_tap;
  reg rvalid_tap;
  reg rready_tap;
  reg [HTID_W-1:0] rid_tap;
  reg [1:0] rresp_tap;
  reg rlast_tap;
  reg awvalid_tap;
  reg awready_tap;
  reg [HTID_W-1:0] awid_tap;
  reg [LINE_W-1:0] aw_line_tap;
  reg bvalid_tap;
  reg bready_tap;
  reg [HTID_W-1:0] bid_tap;
  reg [1:0] bresp_tap;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_tap <= 1'b0;
      snp_valid_tap <= 1'b0;
      rsp_in_valid_tap <= 1'b0;
      rsp_out_valid_tap <= 1'b0;
      dat_in_valid_tap <= 1'b0;
      dat_out_valid_tap <= 1'b0;
      arvalid_tap <= 1'b0;
      arready_tap <= 1'b0;
      rvalid_tap <= 1'b0;
      rready_tap <= 1'b0;
      awvalid_tap <= 1'b0;
      awready_tap <= 1'b0;
      bvalid_tap <= 1'b0;
      bready_tap <= 1'b0;
    end else begin
      req_valid_tap <= s_req_valid;
      snp_valid_tap <= m_snp_valid;
      rsp_in_valid_tap <= s_rsp_valid;
      rsp_out_valid_tap <= m_rsp_valid;
      dat_in_valid_tap <= s_dat_valid;
      dat_out_valid_tap <= m_dat_valid;
      arvalid_tap <= m_axi_arvalid;
      arready_tap <= m_axi_arready;
      rvalid_tap <= m_axi_rvalid;
      rready_tap <= m_axi_rready;
      awvalid_tap <= m_axi_awvalid;
      awready_tap <= m_axi_awready;
      bvalid_tap <= m_axi_bvalid;
      bready_tap <= m_axi_bready;
    end
  end

  always @(posedge clk) begin
    req_opcode_tap <= s_req_opcode;
    req_src_tap <= s_req_src;
    req_qos_tap <= s_req_qos;
    req_line_tap <= s_req_line;
    req_stash_valid_tap <= s_req_stash_valid;
    req_stash_tgt_tap <= s_req_stash_tgt;

    snp_opcode_tap <= m_snp_opcode;
    snp_tgt_tap <= m_snp_tgt;
    snp_htid_tap <= m_snp_htid;
    snp_line_tap <= m_snp_line;
    snp_fwd_id_tap <= m_snp_fwd_id;
    snp_ack_to_req_tap <= m_snp_ack_to_req;

    rsp_in_opcode_tap <= s_rsp_opcode;
    rsp_in_src_tap <= s_rsp_src;
    rsp_in_htid_tap <= s_rsp_htid;
    rsp_in_state_tap <= s_rsp_state;
    rsp_in_with_data_tap <= s_rsp_with_data;
    rsp_in_pass_dirty_tap <= s_rsp_pass_dirty;
    rsp_in_from_buf_tap <= s_rsp_from_buf;

    rsp_out_opcode_tap <= m_rsp_opcode;
    rsp_out_tgt_tap <= m_rsp_tgt;
    rsp_out_htid_tap <= m_rsp_htid;
    rsp_out_state_tap <= m_rsp_state;
    rsp_out_fwd_tap <= m_rsp_fwd;
    rsp_out_err_tap <= m_rsp_err;

    dat_in_opcode_tap <= s_dat_opcode;
    dat_in_src_tap <= s_dat_src;
    dat_in_htid_tap <= s_dat_htid;
    dat_in_beat_tap <= s_dat_beat;
    dat_in_poison_tap <= s_dat_poison;

    dat_out_opcode_tap <= m_dat_opcode;
    dat_out_tgt_tap <= m_dat_tgt;
    dat_out_htid_tap <= m_dat_htid;
    dat_out_beat_tap <= m_dat_beat;
    dat_out_poison_tap <= m_dat_poison;
    dat_out_state_tap <= m_dat_state;

    arid_tap <= m_axi_arid;
    ar_line_tap <= m_axi_ar_line;
    rid_tap <= m_axi_rid;
    rresp_tap <= m_axi_rresp;
    rlast_tap <= m_axi_rlast;
    awid_tap <= m_axi_awid;
    aw_line_tap <= m_axi_aw_line;
    bid_tap <= m_axi_bid;
    bresp_tap <= m_axi_bresp;
  end

  // pipeline and tracker taps
  reg new_grant_tap;
  reg [REQ_W-1:0] new_src_tap;
  reg [LINE_W-1:0] new_line_tap;
  reg hf_grant_tap;
  reg [TYPE_W-1:0] hf_type_tap;
  reg [TRK_W-1:0] hf_trk_tap;
  reg [LINE_W-1:0] hf_line_tap;
  reg wake_grant_tap;
  reg [TRK_W-1:0] wake_trk_tap;
  reg [LINE_W-1:0] wake_line_tap;
  reg bi_grant_tap;
  reg [TYPE_W-1:0] bi_type_tap;
  reg [TRK_W-1:0] bi_trk_tap;
  reg [LINE_W-1:0] bi_line_tap;

  reg s2_valid_tap;
  reg [TYPE_W-1:0] s2_type_tap;
  reg [TRK_W-1:0] s2_trk_tap;
  reg [LANE_OPC_W-1:0] s2_opcode_tap;
  reg [REQ_W-1:0] s2_src_tap;
  reg [LINE_W-1:0] s2_line_tap;
  reg s3_chained_tap;
  reg rc_alloc_tap;
  reg [TRK_W-1:0] rc_trk_tap;
  reg free_valid_tap;
  reg [TRK_W-1:0] free_trk_tap;

  reg s5_valid_tap;
  reg [TYPE_W-1:0] s5_type_tap;
  reg [TRK_W-1:0] s5_trk_tap;
  reg [LINE_W-1:0] s5_line_tap;
  reg s5_hit_tap;
  reg [WAY_W-1:0] s5_hit_way_tap;
  reg s5_way_valid_tap;
  reg [WAY_W-1:0] s5_way_tap;
  reg [LANE_OPC_W-1:0] s5_a_opcode_tap;
  reg [REQ_W-1:0] s5_a_src_tap;
  reg [LANE_OPC_W-1:0] s5_b_opcode_tap;
  reg [REQ_W-1:0] s5_b_src_tap;
  reg ecc_corr_tap;
  reg ecc_uncorr_tap;
  reg upd_valid_tap;
  reg [TRK_W-1:0] upd_trk_tap;
  reg sj_valid_tap;
  reg ar_valid_tap;

  reg [EVT_NUM-1:0] events_tap;

  always @(posedge clk) begin
    if (!rst_n) begin
      new_grant_tap <= 1'b0;
      hf_grant_tap <= 1'b0;
      wake_grant_tap <= 1'b0;
      bi_grant_tap <= 1'b0;
      s2_valid_tap <= 1'b0;
      s3_chained_tap <= 1'b0;
      rc_alloc_tap <= 1'b0;
      free_valid_tap <= 1'b0;
      s5_valid_tap <= 1'b0;
      upd_valid_tap <= 1'b0;
      sj_valid_tap <= 1'b0;
      ar_valid_tap <= 1'b0;
      ecc_corr_tap <= 1'b0;
      ecc_uncorr_tap <= 1'b0;
      events_tap <= {EVT_NUM{1'b0}};
    end else begin
      new_grant_tap <= new_grant;
      hf_grant_tap <= hf_grant;
      wake_grant_tap <= wake_grant;
      bi_grant_tap <= bi_grant;
      s2_valid_tap <= s2_valid;
      s3_chained_tap <= s3_chained;
      rc_alloc_tap <= rc_alloc;
      free_valid_tap <= free_valid;
      s5_valid_tap <= s5_valid;
      upd_valid_tap <= upd_valid;
      sj_valid_tap <= sj_valid;
      ar_valid_tap <= ar_valid;
      ecc_corr_tap <= ecc_corr_valid;
      ecc_uncorr_tap <= ecc_uncorr_valid;
      events_tap <= events;
    end
  end

  always @(posedge clk) begin
    new_src_tap <= new_src;
    new_line_tap <= new_line;
    hf_type_tap <= hf_type;
    hf_trk_tap <= hf_trk;
    hf_line_tap <= hf_line;
    wake_trk_tap <= wake_trk;
    wake_line_tap <= wake_line;
    bi_type_tap <= bi_type;
    bi_trk_tap <= bi_trk;
    bi_line_tap <= bi_line;

    s2_type_tap <= s2_type;
    s2_trk_tap <= s2_alloc_trk;
    s2_opcode_tap <= s2_opcode[LANE_OPC_W-1:0];
    s2_src_tap <= s2_src;
    s2_line_tap <= s2_line;
    rc_trk_tap <= rc_trk;
    free_trk_tap <= free_trk;

    s5_type_tap <= s5_type;
    s5_trk_tap <= s5_trk;
    s5_line_tap <= s5_line;
    s5_hit_tap <= s5_hit;
    s5_hit_way_tap <= s5_hit_way;
    s5_way_valid_tap <= s5_way_valid;
    s5_way_tap <= s5_way;
    s5_a_opcode_tap <= s5_a_opcode[LANE_OPC_W-1:0];
    s5_a_src_tap <= s5_a_src;
    s5_b_opcode_tap <= s5_b_opcode[LANE_OPC_W-1:0];
    s5_b_src_tap <= s5_b_src;
    upd_trk_tap <= upd_trk;
  end

  // only REQ_IN shows opcode bit 4
  wire unused_opcode_high = ^{
    s2_opcode[OPC_W-1:LANE_OPC_W], s5_a_opcode[OPC_W-1:LANE_OPC_W], s5_b_opcode[OPC_W-1:LANE_OPC_W]
  };

  // Allocation at S2 is shown in the S3 cycle with the chain result, so its fields wait one cycle.
  wire alloc_new = s2_valid_tap && (s2_type_tap == `GHA_OP_NEW);
  reg alloc_valid_reg;
  reg [TRK_W-1:0] alloc_trk_reg;
  reg [LANE_OPC_W-1:0] alloc_opcode_reg;
  reg [REQ_W-1:0] alloc_src_reg;
  reg [LINE_W-1:0] alloc_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid_reg <= 1'b0;
    end else begin
      alloc_valid_reg <= alloc_new;
    end
  end

  always @(posedge clk) begin
    alloc_trk_reg <= s2_trk_tap;
    alloc_opcode_reg <= s2_opcode_tap;
    alloc_src_reg <= s2_src_tap;
    alloc_line_reg <= s2_line_tap;
  end

  // Copy of each tracker's opcode and requester, written from the allocation taps and read when
  // the tracker is freed. The tracker frees an entry at least a few cycles after allocating it,
  // so the copy is always written before it is read.
  reg [LANE_OPC_W-1:0] copy_opcode[0:N_TRK-1];
  reg [REQ_W-1:0] copy_src[0:N_TRK-1];
  reg copy_recall[0:N_TRK-1];

  always @(posedge clk) begin
    if (alloc_new) begin
      copy_opcode[s2_trk_tap] <= s2_opcode_tap;
      copy_src[s2_trk_tap] <= s2_src_tap;
      copy_recall[s2_trk_tap] <= 1'b0;
    end
    if (rc_alloc_tap) begin
      copy_opcode[rc_trk_tap] <= RECALL_OPCODE[LANE_OPC_W-1:0];
      copy_src[rc_trk_tap] <= {REQ_W{1'b0}};
      copy_recall[rc_trk_tap] <= 1'b1;
    end
  end

  // probe groups
  reg [LANE_W-1:0] group[0:GROUPS-1];
  reg issue_valid;
  reg [TYPE_W-1:0] issue_type;
  reg [TRK_W-1:0] issue_trk;
  reg [LINE_W-1:0] issue_line;
  wire decide_handoff = (s5_type_tap == `GHA_OP_HANDOFF);
  wire ar_fire = arvalid_tap && arready_tap;
  wire r_fire = rvalid_tap && rready_tap;
  wire aw_fire = awvalid_tap && awready_tap;
  wire b_fire = bvalid_tap && bready_tap;
  integer g;

  always @* begin
    issue_valid = new_grant_tap || hf_grant_tap || wake_grant_tap || bi_grant_tap;
    issue_type = `GHA_OP_NEW;
    issue_trk = {TRK_W{1'b0}};
    issue_line = new_line_tap;
    if (hf_grant_tap) begin
      issue_type = hf_type_tap;
      issue_trk  = hf_trk_tap;
      issue_line = hf_line_tap;
    end else if (wake_grant_tap) begin
      issue_type = `GHA_OP_WAKE;
      issue_trk  = wake_trk_tap;
      issue_line = wake_line_tap;
    end else if (bi_grant_tap) begin
      issue_type = bi_type_tap;
      issue_trk  = bi_trk_tap;
      issue_line = bi_line_tap;
    end

    for (g = 0; g < GROUPS; g = g + 1) begin
      group[g] = {LANE_W{1'b0}};
    end

    group[`GHA_PRB_REQ_IN][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_REQ_IN][`GHA_LANE_OPCODE] = req_opcode_tap[LANE_OPC_W-1:0];
    group[`GHA_PRB_REQ_IN][`GHA_LANE_NODE] = req_src_tap;
    group[`GHA_PRB_REQ_IN][HTID_LSB+:NODE_W] = req_stash_tgt_tap;
    group[`GHA_PRB_REQ_IN][`GHA_LANE_LINE] = req_line_tap;
    group[`GHA_PRB_REQ_IN][59:58] = req_qos_tap;
    group[`GHA_PRB_REQ_IN][60] = req_opcode_tap[LANE_OPC_W];
    group[`GHA_PRB_REQ_IN][61] = req_stash_valid_tap;

    group[`GHA_PRB_SNP_OUT][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_SNP_OUT][`GHA_LANE_OPCODE] = {1'b0, snp_opcode_tap};
    group[`GHA_PRB_SNP_OUT][`GHA_LANE_NODE] = snp_tgt_tap;
    group[`GHA_PRB_SNP_OUT][`GHA_LANE_HTID] = snp_htid_tap;
    group[`GHA_PRB_SNP_OUT][`GHA_LANE_LINE] = snp_line_tap;
    group[`GHA_PRB_SNP_OUT][58] = snp_ack_to_req_tap;
    group[`GHA_PRB_SNP_OUT][62:59] = snp_fwd_id_tap;

    group[`GHA_PRB_RSP_IN][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_RSP_IN][`GHA_LANE_OPCODE] = {1'b0, rsp_in_opcode_tap};
    group[`GHA_PRB_RSP_IN][`GHA_LANE_NODE] = rsp_in_src_tap;
    group[`GHA_PRB_RSP_IN][`GHA_LANE_HTID] = rsp_in_htid_tap;
    group[`GHA_PRB_RSP_IN][60:58] = rsp_in_state_tap;
    group[`GHA_PRB_RSP_IN][61] = rsp_in_with_data_tap;
    group[`GHA_PRB_RSP_IN][62] = rsp_in_pass_dirty_tap;
    group[`GHA_PRB_RSP_IN][63] = rsp_in_from_buf_tap;

    group[`GHA_PRB_RSP_OUT][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_RSP_OUT][`GHA_LANE_OPCODE] = {1'b0, rsp_out_opcode_tap};
    group[`GHA_PRB_RSP_OUT][`GHA_LANE_NODE] = rsp_out_tgt_tap;
    group[`GHA_PRB_RSP_OUT][`GHA_LANE_HTID] = rsp_out_htid_tap;
    group[`GHA_PRB_RSP_OUT][60:58] = rsp_out_state_tap;
    group[`GHA_PRB_RSP_OUT][61] = rsp_out_fwd_tap;
    group[`GHA_PRB_RSP_OUT][63:62] = rsp_out_err_tap;

    group[`GHA_PRB_DAT_IN][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_DAT_IN][`GHA_LANE_OPCODE] = {2'b00, dat_in_opcode_tap};
    group[`GHA_PRB_DAT_IN][`GHA_LANE_NODE] = dat_in_src_tap;
    group[`GHA_PRB_DAT_IN][`GHA_LANE_HTID] = dat_in_htid_tap;
    group[`GHA_PRB_DAT_IN][58] = dat_in_beat_tap;
    group[`GHA_PRB_DAT_IN][59] = dat_in_poison_tap;

    group[`GHA_PRB_DAT_OUT][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_DAT_OUT][`GHA_LANE_OPCODE] = {2'b00, dat_out_opcode_tap};
    group[`GHA_PRB_DAT_OUT][`GHA_LANE_NODE] = dat_out_tgt_tap;
    group[`GHA_PRB_DAT_OUT][`GHA_LANE_HTID] = dat_out_htid_tap;
    group[`GHA_PRB_DAT_OUT][58] = dat_out_beat_tap;
    group[`GHA_PRB_DAT_OUT][59] = dat_out_poison_tap;
    group[`GHA_PRB_DAT_OUT][62:60] = dat_out_state_tap;

    group[`GHA_PRB_AXI_AR][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_AXI_AR][`GHA_LANE_HTID] = arid_tap;
    group[`GHA_PRB_AXI_AR][`GHA_LANE_LINE] = ar_line_tap;

    group[`GHA_PRB_AXI_R][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_AXI_R][`GHA_LANE_HTID] = rid_tap;
    group[`GHA_PRB_AXI_R][59:58] = rresp_tap;
    group[`GHA_PRB_AXI_R][60] = rlast_tap;

    group[`GHA_PRB_AXI_AW][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_AXI_AW][`GHA_LANE_HTID] = awid_tap;
    group[`GHA_PRB_AXI_AW][`GHA_LANE_LINE] = aw_line_tap;

    group[`GHA_PRB_AXI_B][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_AXI_B][`GHA_LANE_HTID] = bid_tap;
    group[`GHA_PRB_AXI_B][59:58] = bresp_tap;

    group[`GHA_PRB_PIPE_ISSUE][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_PIPE_ISSUE][`GHA_LANE_OPCODE] = {1'b0, issue_type};
    group[`GHA_PRB_PIPE_ISSUE][NODE_LSB+:REQ_W] = new_grant_tap ? new_src_tap : {REQ_W{1'b0}};
    group[`GHA_PRB_PIPE_ISSUE][HTID_LSB+:TRK_W] = issue_trk;
    group[`GHA_PRB_PIPE_ISSUE][`GHA_LANE_LINE] = issue_line;

    group[`GHA_PRB_PIPE_DECIDE][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_PIPE_DECIDE][`GHA_LANE_OPCODE] = decide_handoff ? s5_b_opcode_tap : s5_a_opcode_tap;
    group[`GHA_PRB_PIPE_DECIDE][NODE_LSB+:REQ_W] = decide_handoff ? s5_b_src_tap : s5_a_src_tap;
    group[`GHA_PRB_PIPE_DECIDE][HTID_LSB+:TRK_W] = upd_trk_tap;
    group[`GHA_PRB_PIPE_DECIDE][`GHA_LANE_LINE] = s5_line_tap;
    group[`GHA_PRB_PIPE_DECIDE][58] = s5_hit_tap;
    group[`GHA_PRB_PIPE_DECIDE][59] = sj_valid_tap;
    group[`GHA_PRB_PIPE_DECIDE][60] = ar_valid_tap;

    group[`GHA_PRB_TRK_ALLOC][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_TRK_ALLOC][`GHA_LANE_OPCODE] = alloc_opcode_reg;
    group[`GHA_PRB_TRK_ALLOC][NODE_LSB+:REQ_W] = alloc_src_reg;
    group[`GHA_PRB_TRK_ALLOC][HTID_LSB+:TRK_W] = alloc_trk_reg;
    group[`GHA_PRB_TRK_ALLOC][`GHA_LANE_LINE] = alloc_line_reg;
    group[`GHA_PRB_TRK_ALLOC][58] = s3_chained_tap;

    group[`GHA_PRB_TRK_FREE][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_TRK_FREE][`GHA_LANE_OPCODE] = copy_opcode[free_trk_tap];
    group[`GHA_PRB_TRK_FREE][NODE_LSB+:REQ_W] = copy_src[free_trk_tap];
    group[`GHA_PRB_TRK_FREE][HTID_LSB+:TRK_W] = free_trk_tap;
    group[`GHA_PRB_TRK_FREE][58] = copy_recall[free_trk_tap];

    group[`GHA_PRB_SF_LOOKUP][`GHA_LANE_VALID] = 1'b1;
    group[`GHA_PRB_SF_LOOKUP][`GHA_LANE_OPCODE] = {1'b0, s5_type_tap};
    group[`GHA_PRB_SF_LOOKUP][NODE_LSB+:REQ_W] = s5_a_src_tap;
    group[`GHA_PRB_SF_LOOKUP][HTID_LSB+:TRK_W] = s5_trk_tap;
    group[`GHA_PRB_SF_LOOKUP][`GHA_LANE_LINE] = s5_line_tap;
    group[`GHA_PRB_SF_LOOKUP][58] = s5_hit_tap;
    group[`GHA_PRB_SF_LOOKUP][WAY_LSB+:WAY_W] = s5_hit_tap ? s5_hit_way_tap :
        (s5_way_valid_tap ? s5_way_tap : {WAY_W{1'b0}});
    group[`GHA_PRB_SF_LOOKUP][63] = ecc_corr_tap || ecc_uncorr_tap;

    // a lane without a valid sample reads 0
    group[`GHA_PRB_REQ_IN] = req_valid_tap ? group[`GHA_PRB_REQ_IN] : {LANE_W{1'b0}};
    group[`GHA_PRB_SNP_OUT] = snp_valid_tap ? group[`GHA_PRB_SNP_OUT] : {LANE_W{1'b0}};
    group[`GHA_PRB_RSP_IN] = rsp_in_valid_tap ? group[`GHA_PRB_RSP_IN] : {LANE_W{1'b0}};
    group[`GHA_PRB_RSP_OUT] = rsp_out_valid_tap ? group[`GHA_PRB_RSP_OUT] : {LANE_W{1'b0}};
    group[`GHA_PRB_DAT_IN] = dat_in_valid_tap ? group[`GHA_PRB_DAT_IN] : {LANE_W{1'b0}};
    group[`GHA_PRB_DAT_OUT] = dat_out_valid_tap ? group[`GHA_PRB_DAT_OUT] : {LANE_W{1'b0}};
    group[`GHA_PRB_AXI_AR] = ar_fire ? group[`GHA_PRB_AXI_AR] : {LANE_W{1'b0}};
    group[`GHA_PRB_AXI_R] = r_fire ? group[`GHA_PRB_AXI_R] : {LANE_W{1'b0}};
    group[`GHA_PRB_AXI_AW] = aw_fire ? group[`GHA_PRB_AXI_AW] : {LANE_W{1'b0}};
    group[`GHA_PRB_AXI_B] = b_fire ? group[`GHA_PRB_AXI_B] : {LANE_W{1'b0}};
    group[`GHA_PRB_PIPE_ISSUE] = issue_valid ? group[`GHA_PRB_PIPE_ISSUE] : {LANE_W{1'b0}};
    group[`GHA_PRB_PIPE_DECIDE] = upd_valid_tap ? group[`GHA_PRB_PIPE_DECIDE] : {LANE_W{1'b0}};
    group[`GHA_PRB_TRK_ALLOC] = alloc_valid_reg ? group[`GHA_PRB_TRK_ALLOC] : {LANE_W{1'b0}};
    group[`GHA_PRB_TRK_FREE] = free_valid_tap ? group[`GHA_PRB_TRK_FREE] : {LANE_W{1'b0}};
    group[`GHA_PRB_SF_LOOKUP] = s5_valid_tap ? group[`GHA_PRB_SF_LOOKUP] : {LANE_W{1'b0}};
  end

  // multiplexer tree, the select follows its sample down the tree
  genvar lane;
  genvar quad;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [1:0] group_sel = lane_sel[lane*`GHA_DBG_GROUP_W+:2];
      reg [LANE_W-1:0] quad_reg[0:QUADS-1];
      reg [1:0] quad_sel_reg;
      reg [LANE_W-1:0] lane_reg;

      for (quad = 0; quad < QUADS; quad = quad + 1) begin : g_quad
        localparam [1:0] QUAD = quad;

        always @(posedge clk) begin
          quad_reg[quad] <= group[{QUAD, group_sel}];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          quad_sel_reg <= 2'd0;
        end else begin
          quad_sel_reg <= lane_sel[lane*`GHA_DBG_GROUP_W+2+:2];
        end
      end

      always @(posedge clk) begin
        lane_reg <= quad_reg[quad_sel_reg];
      end

      assign lanes[lane*LANE_W+:LANE_W] = lane_reg;
    end
  endgenerate

  // events, lined up and chosen
  reg [EVT_NUM-1:0] events_early_reg;
  reg [1:0] evt_pick_reg;
  wire [EVT_NUM-1:0] events_aligned = (events_tap & EVT_LATE) | (events_early_reg & ~EVT_LATE);
  wire [EVT_SPACE-1:0] events_padded = {{(EVT_SPACE - EVT_NUM) {1'b0}}, events_aligned};

  always @(posedge clk) begin
    if (!rst_n) begin
      events_early_reg <= {EVT_NUM{1'b0}};
      evt_pick_reg <= 2'b00;
    end else begin
      events_early_reg <= events_tap;
      evt_pick_reg[0] <= events_padded[evt_sel[0+:EVT_W]];
      evt_pick_reg[1] <= events_padded[evt_sel[EVT_W+:EVT_W]];
    end
  end

  assign lane_events = evt_pick_reg;

endmodule

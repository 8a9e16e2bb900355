// Debug unit: probe lanes, comparators, trigger engine and trace buffer
//
// The unit only observes. Its outputs are the read data of its own registers and three interrupt
// pulses, and every observed net feeds exactly one tap flop in the probe network. The core does the
// work and the register block holds its settings and reads its status.
`include "gha_defs.vh"

module gha_dbg #(
    parameter N_REQ   = 16,
    parameter N_TRK   = 128,
    parameter SF_WAYS = 16
) (
    input wire clk,
    input wire rst_n,

    // register port from the APB slave
    input wire dbg_reg_read,
    input wire dbg_reg_write,
    input wire [8:0] dbg_reg_addr,
    input wire [31:0] dbg_reg_wdata,
    input wire [3:0] dbg_reg_strb,
    output wire [31:0] dbg_reg_rdata,
    output wire dbg_reg_mapped,

    // interrupt sources
    output wire int_trigger,
    output wire int_fail,
    output wire int_done,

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
    input wire [`GHA_EVT_NUM-1:0] events
);

  localparam LANES = `GHA_DBG_LANES;
  localparam CMPS = `GHA_DBG_CMPS;
  localparam LINE_W = `GHA_LINE_W;
  localparam OPC_W = `GHA_LANE_OPCODE_W;
  localparam NODE_W = `GHA_NODE_W;
  localparam STATE_W = `GHA_DBG_STATE_W;
  localparam CNT_W = `GHA_DBG_CNT_W;
  localparam PTR_W = `GHA_DBG_TRACE_PTR_W;

  // settings
  wire [LANES*`GHA_DBG_GROUP_W-1:0] lane_sel;
  wire [2*`GHA_EVT_W-1:0] evt_sel;
  wire [CMPS*LINE_W-1:0] cmp_line;
  wire [CMPS*LINE_W-1:0] cmp_line_mask;
  wire [CMPS*OPC_W-1:0] cmp_opcode;
  wire [CMPS*OPC_W-1:0] cmp_opcode_mask;
  wire [CMPS*NODE_W-1:0] cmp_node;
  wire [CMPS*NODE_W-1:0] cmp_node_mask;
  wire [CMPS*2-1:0] cmp_lane;
  wire arm;
  wire [`GHA_DBG_STATES*`GHA_DBG_BRANCHES*32-1:0] branches;
  wire [1:0] cnt_mode;
  wire [2*3-1:0] cnt_input;
  wire [2*CNT_W-1:0] cnt_compare;
  wire clear_triggered;
  wire clear_failed;
  wire mode_circular;
  wire [1:0] trace_lane;
  wire [LANES-1:0] qual;
  wire [PTR_W-1:0] post_count;
  wire cmd_start;
  wire cmd_stop;
  wire rd_ptr_write;
  wire [PTR_W-1:0] rd_ptr_data;
  wire rd_advance;

  // status
  wire [STATE_W-1:0] trig_state;
  wire trig_triggered;
  wire trig_failed;
  wire [2*CNT_W-1:0] cnt_value;
  wire trace_running;
  wire trace_done;
  wire trace_triggered;
  wire trace_wrapped;
  wire [PTR_W-1:0] trace_wr_ptr;
  wire [PTR_W-1:0] trace_rd_ptr;
  wire [`GHA_DBG_TRACE_W-1:0] trace_window;

  // probe, trigger and trace
  gha_dbg_core #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK),
      .SF_WAYS(SF_WAYS)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .int_trigger(int_trigger),
      .int_fail(int_fail),
      .int_done(int_done),
      .s_req_valid(s_req_valid),
      .s_req_opcode(s_req_opcode),
      .s_req_src(s_req_src),
      .s_req_qos(s_req_qos),
      .s_req_line(s_req_line),
      .s_req_stash_valid(s_req_stash_valid),
      .s_req_stash_tgt(s_req_stash_tgt),
      .m_snp_valid(m_snp_valid),
      .m_snp_opcode(m_snp_opcode),
      .m_snp_tgt(m_snp_tgt),
      .m_snp_htid(m_snp_htid),
      .m_snp_line(m_snp_line),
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
      .m_axi_ar_line(m_axi_ar_line),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_aw_line(m_axi_aw_line),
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
      .free_valid(free_valid),
      .free_trk(free_trk),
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
      .events(events),
      .lane_sel(lane_sel),
      .evt_sel(evt_sel),
      .cmp_line(cmp_line),
      .cmp_line_mask(cmp_line_mask),
      .cmp_opcode(cmp_opcode),
      .cmp_opcode_mask(cmp_opcode_mask),
      .cmp_node(cmp_node),
      .cmp_node_mask(cmp_node_mask),
      .cmp_lane(cmp_lane),
      .arm(arm),
      .branches(branches),
      .cnt_mode(cnt_mode),
      .cnt_input(cnt_input),
      .cnt_compare(cnt_compare),
      .clear_triggered(clear_triggered),
      .clear_failed(clear_failed),
      .mode_circular(mode_circular),
      .trace_lane(trace_lane),
      .qual(qual),
      .post_count(post_count),
      .cmd_start(cmd_start),
      .cmd_stop(cmd_stop),
      .rd_ptr_write(rd_ptr_write),
      .rd_ptr_data(rd_ptr_data),
      .rd_advance(rd_advance),
      .trig_state(trig_state),
      .trig_triggered(trig_triggered),
      .trig_failed(trig_failed),
      .cnt_value(cnt_value),
      .trace_running(trace_running),
      .trace_done(trace_done),
      .trace_triggered(trace_triggered),
      .trace_wrapped(trace_wrapped),
      .trace_wr_ptr(trace_wr_ptr),
      .trace_rd_ptr(trace_rd_ptr),
      .trace_window(trace_window)
  );

  // registers
  gha_dbg_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .dbg_reg_read(dbg_reg_read),
      .dbg_reg_write(dbg_reg_write),
      .dbg_reg_addr(dbg_reg_addr),
      .dbg_reg_wdata(dbg_reg_wdata),
      .dbg_reg_strb(dbg_reg_strb),
      .dbg_reg_rdata(dbg_reg_rdata),
      .dbg_reg_mapped(dbg_reg_mapped),
      .lane_sel(lane_sel),
      .evt_sel(evt_sel),
      .cmp_line(cmp_line),
      .cmp_line_mask(cmp_line_mask),
      .cmp_opcode(cmp_opcode),
      .cmp_opcode_mask(cmp_opcode_mask),
      .cmp_node(cmp_node),
      .cmp_node_mask(cmp_node_mask),
      .cmp_lane(cmp_lane),
      .arm(arm),
      .branches(branches),
      .cnt_mode(cnt_mode),
      .cnt_input(cnt_input),
      .cnt_compare(cnt_compare),
      .clear_triggered(clear_triggered),
      .clear_failed(clear_failed),
      .trig_state(trig_state),
      .trig_triggered(trig_triggered),
      .trig_failed(trig_failed),
      .cnt_value(cnt_value),
      .mode_circular(mode_circular),
      .trace_lane(trace_lane),
      .qual(qual),
      .post_count(post_count),
      .cmd_start(cmd_start),
      .cmd_stop(cmd_stop),
      .rd_ptr_write(rd_ptr_write),
      .rd_ptr_data(rd_ptr_data),
      .rd_advance(rd_advance),
      .trace_running(trace_running),
      .trace_done(trace_done),
      .trace_triggered(trace_triggered),
      .trace_wrapped(trace_wrapped),
      .trace_wr_ptr(trace_wr_ptr),
      .trace_rd_ptr(trace_rd_ptr),
      .trace_window(trace_window)
  );

endmodule

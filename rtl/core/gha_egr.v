// Response and completion egress
//
// Immediate responses from the decision stage and deferred Comp and CompData jobs from the
// trackers are queued and sent under the outbound response and data credits. The immediate queue
// has no backpressure, so it holds one message for every tracker. CompData reads both beats from
// the data buffer (only the named beat for an atomic's old value) and reserves a data credit for
// each beat before the read, so a beat never waits at the port.
`include "gha_defs.vh"

module gha_egr #(
    parameter N_REQ = 16,
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,

    // immediate messages from the decision
    input wire egr1_valid,
    input wire [`GHA_EGR_KIND_W-1:0] egr1_kind,
    input wire [$clog2(N_TRK)-1:0] egr1_trk,
    input wire [$clog2(N_REQ)-1:0] egr1_tgt,
    input wire [`GHA_TXN_W-1:0] egr1_txn_id,
    input wire [`GHA_STATE_W-1:0] egr1_state,
    input wire [`GHA_ACKCNT_W-1:0] egr1_ack_cnt,
    input wire egr1_fwd,
    input wire [`GHA_ERR_W-1:0] egr1_err,

    // deferred messages from the trackers
    input wire egr2_valid,
    input wire [`GHA_EGR_KIND_W-1:0] egr2_kind,
    input wire [$clog2(N_TRK)-1:0] egr2_trk,
    input wire [$clog2(N_REQ)-1:0] egr2_tgt,
    input wire [`GHA_TXN_W-1:0] egr2_txn_id,
    input wire [`GHA_STATE_W-1:0] egr2_state,
    input wire [`GHA_ACKCNT_W-1:0] egr2_ack_cnt,
    input wire egr2_fwd,
    input wire [`GHA_ERR_W-1:0] egr2_err,
    input wire egr2_single,
    input wire egr2_beat,
    input wire egr2_stash,
    output wire egr2_ready,

    // response port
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

    // data port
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

    // data buffer read client A
    output wire rda_valid,
    output wire [$clog2(N_TRK)-1:0] rda_trk,
    output wire rda_beat,
    input wire rda_ready,
    input wire [`GHA_DATA_W-1:0] rda_data,
    input wire rda_poison,
    input wire rda_poison_any,
    input wire rda_data_valid,

    // completion to the trackers, monitors
    output wire rsp_sent_valid,
    output wire [$clog2(N_TRK)-1:0] rsp_sent_trk,
    output wire dat_sent_valid,
    output wire [$clog2(N_TRK)-1:0] dat_sent_trk,
    output wire [$clog2(N_TRK):0] queue_depth,
    output wire evt_rsp_sent,
    output wire evt_dat_sent,
    output wire evt_comp_stale
);

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam DEPTH_W = TRK_W + 1;
  localparam IMMEDIATE_DEPTH = N_TRK;
  localparam DEFERRED_DEPTH = 4;
  localparam CREDIT_W = `GHA_CRD_CNT_W;

  // message fields, packed from the top
  localparam MSG_W = `GHA_EGR_KIND_W + TRK_W + REQ_W + `GHA_TXN_W + `GHA_STATE_W + `GHA_ACKCNT_W + 1 + `GHA_ERR_W;
  localparam ERR_LSB = 0;
  localparam FWD_LSB = ERR_LSB + `GHA_ERR_W;
  localparam ACK_LSB = FWD_LSB + 1;
  localparam STATE_LSB = ACK_LSB + `GHA_ACKCNT_W;
  localparam TXN_LSB = STATE_LSB + `GHA_STATE_W;
  localparam TGT_LSB = TXN_LSB + `GHA_TXN_W;
  localparam TRK_LSB = TGT_LSB + REQ_W;
  localparam KIND_LSB = TRK_LSB + TRK_W;

  wire [MSG_W-1:0] egr1_msg = {
    egr1_kind, egr1_trk, egr1_tgt, egr1_txn_id, egr1_state, egr1_ack_cnt, egr1_fwd, egr1_err
  };
  // The trackers keep one state, the grant of a CompData. A deferred Comp grants nothing, so it
  // carries I in its state field.
  wire [MSG_W-1:0] egr2_msg = {
    egr2_kind, egr2_trk, egr2_tgt, egr2_txn_id, `GHA_ST_I, egr2_ack_cnt, egr2_fwd, egr2_err
  };

  // CompData jobs need no kind or forward flag
  localparam JOB_W = 3 + TRK_W + REQ_W + `GHA_TXN_W + `GHA_STATE_W + `GHA_ACKCNT_W + `GHA_ERR_W;
  localparam JOB_ERR_LSB = 0;
  localparam JOB_ACK_LSB = JOB_ERR_LSB + `GHA_ERR_W;
  localparam JOB_STATE_LSB = JOB_ACK_LSB + `GHA_ACKCNT_W;
  localparam JOB_TXN_LSB = JOB_STATE_LSB + `GHA_STATE_W;
  localparam JOB_TGT_LSB = JOB_TXN_LSB + `GHA_TXN_W;
  localparam JOB_TRK_LSB = JOB_TGT_LSB + REQ_W;
  localparam JOB_BEAT_LSB = JOB_TRK_LSB + TRK_W;
  localparam JOB_SINGLE_LSB = JOB_BEAT_LSB + 1;
  localparam JOB_STASH_LSB = JOB_SINGLE_LSB + 1;

  wire [JOB_W-1:0] egr2_job = {
    egr2_stash, egr2_single, egr2_beat, egr2_trk, egr2_tgt, egr2_txn_id, egr2_state, egr2_ack_cnt, egr2_err
  };

  // queues
  wire immediate_empty;
  // verilator lint_off UNUSEDSIGNAL
  // The immediate queue is sized so it cannot fill; only the bound checker reads this flag.
  wire immediate_full;
  // verilator lint_on UNUSEDSIGNAL
  wire [$clog2(IMMEDIATE_DEPTH+1)-1:0] immediate_count;
  wire [MSG_W-1:0] immediate_msg;
  wire immediate_pop;

  wire deferred_rsp_empty;
  wire deferred_rsp_full;
  wire [$clog2(DEFERRED_DEPTH+1)-1:0] deferred_rsp_count;
  wire [MSG_W-1:0] deferred_rsp_msg;
  wire deferred_rsp_pop;

  wire data_job_empty;
  wire data_job_full;
  wire [$clog2(DEFERRED_DEPTH+1)-1:0] data_job_count;
  wire [JOB_W-1:0] data_job;
  wire data_job_pop;

  wire egr2_is_data = (egr2_kind == `GHA_EGR_COMP_DATA);
  assign egr2_ready = egr2_is_data ? !data_job_full : !deferred_rsp_full;
  wire deferred_rsp_push = egr2_valid && egr2_ready && !egr2_is_data;
  wire data_job_in = egr2_valid && egr2_ready && egr2_is_data;

  // A data job that finds its queue empty asks for its first beat in the cycle it arrives. It is
  // stored only when it is not finished in that cycle.
  wire data_job_bypass = data_job_empty && data_job_in;
  wire data_job_done_now;
  wire data_job_push = data_job_in && !(data_job_empty && data_job_done_now);

  gha_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(IMMEDIATE_DEPTH)
  ) u_immediate (
      .clk(clk),
      .rst_n(rst_n),
      .push(egr1_valid),
      .push_data(egr1_msg),
      .pop(immediate_pop),
      .pop_data(immediate_msg),
      .empty(immediate_empty),
      .full(immediate_full),
      .count(immediate_count)
  );

  gha_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(DEFERRED_DEPTH)
  ) u_deferred_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .push(deferred_rsp_push),
      .push_data(egr2_msg),
      .pop(deferred_rsp_pop),
      .pop_data(deferred_rsp_msg),
      .empty(deferred_rsp_empty),
      .full(deferred_rsp_full),
      .count(deferred_rsp_count)
  );

  gha_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(DEFERRED_DEPTH)
  ) u_data_job (
      .clk(clk),
      .rst_n(rst_n),
      .push(data_job_push),
      .push_data(egr2_job),
      .pop(data_job_pop),
      .pop_data(data_job),
      .empty(data_job_empty),
      .full(data_job_full),
      .count(data_job_count)
  );

  // response port: round robin between the two response queues
  reg [CREDIT_W-1:0] rsp_credit_reg;
  wire [1:0] rsp_request = {!deferred_rsp_empty, !immediate_empty};
  wire [1:0] rsp_grant;
  wire rsp_send = (rsp_credit_reg != {CREDIT_W{1'b0}}) && (|rsp_request);

  gha_rr_arbiter #(
      .N(2)
  ) u_rsp_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(rsp_request),
      .advance(rsp_send),
      .grant(rsp_grant)
  );

  assign immediate_pop = rsp_send && rsp_grant[0];
  assign deferred_rsp_pop = rsp_send && rsp_grant[1];
  wire [MSG_W-1:0] rsp_msg = rsp_grant[0] ? immediate_msg : deferred_rsp_msg;

  reg [`GHA_RSP_OP_W-1:0] rsp_opcode;
  always @(*) begin
    case (rsp_msg[KIND_LSB+:`GHA_EGR_KIND_W])
      `GHA_EGR_DBID: rsp_opcode = `GHA_RSP_DBID;
      `GHA_EGR_COMP_STALE: rsp_opcode = `GHA_RSP_COMP_STALE;
      default: rsp_opcode = `GHA_RSP_COMP;
    endcase
  end

  reg m_rsp_valid_reg;
  reg [`GHA_RSP_OP_W-1:0] m_rsp_opcode_reg;
  reg [TRK_W-1:0] m_rsp_trk_reg;
  reg [REQ_W-1:0] m_rsp_tgt_reg;
  reg [`GHA_TXN_W-1:0] m_rsp_txn_id_reg;
  reg [`GHA_STATE_W-1:0] m_rsp_state_reg;
  reg [`GHA_ACKCNT_W-1:0] m_rsp_ack_cnt_reg;
  reg m_rsp_fwd_reg;
  reg [`GHA_ERR_W-1:0] m_rsp_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_credit_reg <= {CREDIT_W{1'b0}};
      m_rsp_valid_reg <= 1'b0;
      m_rsp_opcode_reg <= `GHA_RSP_COMP;
      m_rsp_trk_reg <= {TRK_W{1'b0}};
      m_rsp_tgt_reg <= {REQ_W{1'b0}};
      m_rsp_txn_id_reg <= {`GHA_TXN_W{1'b0}};
      m_rsp_state_reg <= `GHA_ST_I;
      m_rsp_ack_cnt_reg <= {`GHA_ACKCNT_W{1'b0}};
      m_rsp_fwd_reg <= 1'b0;
      m_rsp_err_reg <= `GHA_ERR_OK;
    end else begin
      rsp_credit_reg <= rsp_credit_reg + {{(CREDIT_W - 1) {1'b0}}, m_rsp_crd_rtn} -
          {{(CREDIT_W - 1) {1'b0}}, rsp_send};
      m_rsp_valid_reg <= rsp_send;
      if (rsp_send) begin
        m_rsp_opcode_reg <= rsp_opcode;
        m_rsp_trk_reg <= rsp_msg[TRK_LSB+:TRK_W];
        m_rsp_tgt_reg <= rsp_msg[TGT_LSB+:REQ_W];
        m_rsp_txn_id_reg <= rsp_msg[TXN_LSB+:`GHA_TXN_W];
        m_rsp_state_reg <= rsp_msg[STATE_LSB+:`GHA_STATE_W];
        m_rsp_ack_cnt_reg <= rsp_msg[ACK_LSB+:`GHA_ACKCNT_W];
        m_rsp_fwd_reg <= rsp_msg[FWD_LSB];
        m_rsp_err_reg <= rsp_msg[ERR_LSB+:`GHA_ERR_W];
      end
    end
  end

  // data port: read request, data return, beat out
  reg [CREDIT_W-1:0] dat_credit_reg;
  reg beat_reg;
  reg pend_valid_reg;
  reg pend_beat_reg;
  reg pend_single_reg;
  reg pend_stash_reg;
  reg [TRK_W-1:0] pend_trk_reg;
  reg [REQ_W-1:0] pend_tgt_reg;
  reg [`GHA_TXN_W-1:0] pend_txn_id_reg;
  reg [`GHA_STATE_W-1:0] pend_state_reg;
  reg [`GHA_ACKCNT_W-1:0] pend_ack_cnt_reg;
  reg [`GHA_ERR_W-1:0] pend_err_reg;

  wire [JOB_W-1:0] job = data_job_empty ? egr2_job : data_job;
  wire job_single = job[JOB_SINGLE_LSB];
  wire job_beat = job_single ? job[JOB_BEAT_LSB] : beat_reg;
  wire job_last = job_single || beat_reg;
  assign rda_valid = (!data_job_empty || data_job_bypass) && (dat_credit_reg != {CREDIT_W{1'b0}});
  assign rda_trk   = job[JOB_TRK_LSB+:TRK_W];
  assign rda_beat  = job_beat;
  wire read_accept = rda_valid && rda_ready;
  assign data_job_done_now = read_accept && job_last;
  assign data_job_pop = data_job_done_now && !data_job_empty;

  reg m_dat_valid_reg;
  reg m_dat_beat_reg;
  reg m_dat_single_reg;
  reg [TRK_W-1:0] m_dat_trk_reg;
  reg [REQ_W-1:0] m_dat_tgt_reg;
  reg [`GHA_TXN_W-1:0] m_dat_txn_id_reg;
  reg [`GHA_DATA_W-1:0] m_dat_data_reg;
  reg m_dat_poison_reg;
  reg [`GHA_STATE_W-1:0] m_dat_state_reg;
  reg [`GHA_ACKCNT_W-1:0] m_dat_ack_cnt_reg;
  reg [`GHA_ERR_W-1:0] m_dat_err_reg;

  wire beat_arrives = pend_valid_reg && rda_data_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_credit_reg <= {CREDIT_W{1'b0}};
      beat_reg <= 1'b0;
      pend_valid_reg <= 1'b0;
      pend_beat_reg <= 1'b0;
      pend_single_reg <= 1'b0;
      pend_stash_reg <= 1'b0;
      pend_trk_reg <= {TRK_W{1'b0}};
      pend_tgt_reg <= {REQ_W{1'b0}};
      pend_txn_id_reg <= {`GHA_TXN_W{1'b0}};
      pend_state_reg <= `GHA_ST_I;
      pend_ack_cnt_reg <= {`GHA_ACKCNT_W{1'b0}};
      pend_err_reg <= `GHA_ERR_OK;
      m_dat_valid_reg <= 1'b0;
      m_dat_beat_reg <= 1'b0;
      m_dat_single_reg <= 1'b0;
      m_dat_trk_reg <= {TRK_W{1'b0}};
      m_dat_tgt_reg <= {REQ_W{1'b0}};
      m_dat_txn_id_reg <= {`GHA_TXN_W{1'b0}};
      m_dat_poison_reg <= 1'b0;
      m_dat_state_reg <= `GHA_ST_I;
      m_dat_ack_cnt_reg <= {`GHA_ACKCNT_W{1'b0}};
      m_dat_err_reg <= `GHA_ERR_OK;
    end else begin
      dat_credit_reg <= dat_credit_reg + {{(CREDIT_W - 1) {1'b0}}, m_dat_crd_rtn} -
          {{(CREDIT_W - 1) {1'b0}}, read_accept};
      if (read_accept && !job_single) begin
        beat_reg <= !beat_reg;
      end
      pend_valid_reg <= read_accept;
      if (read_accept) begin
        pend_beat_reg <= job_beat;
        pend_single_reg <= job_single;
        pend_stash_reg <= job[JOB_STASH_LSB];
        pend_trk_reg <= job[JOB_TRK_LSB+:TRK_W];
        pend_tgt_reg <= job[JOB_TGT_LSB+:REQ_W];
        pend_txn_id_reg <= job[JOB_TXN_LSB+:`GHA_TXN_W];
        pend_state_reg <= job[JOB_STATE_LSB+:`GHA_STATE_W];
        pend_ack_cnt_reg <= job[JOB_ACK_LSB+:`GHA_ACKCNT_W];
        pend_err_reg <= job[JOB_ERR_LSB+:`GHA_ERR_W];
      end
      m_dat_valid_reg <= beat_arrives;
      if (beat_arrives) begin
        m_dat_beat_reg <= pend_beat_reg;
        m_dat_single_reg <= pend_single_reg;
        m_dat_trk_reg <= pend_trk_reg;
        m_dat_tgt_reg <= pend_tgt_reg;
        m_dat_txn_id_reg <= pend_txn_id_reg;
        m_dat_state_reg <= pend_state_reg;
        m_dat_ack_cnt_reg <= pend_ack_cnt_reg;
        // The old value of an atomic is poisoned only when its line is, whatever its err says.
        // A stash keeps each beat's own poison and takes err from both beats of the slot, so
        // the first beat already carries DATA when only the second is poisoned. The job's DATA
        // (a StashOnce whose read failed) poisons both beats.
        if (pend_stash_reg) begin
          m_dat_poison_reg <= rda_poison || (pend_err_reg == `GHA_ERR_DATA);
          m_dat_err_reg <= (rda_poison_any || (pend_err_reg == `GHA_ERR_DATA)) ? `GHA_ERR_DATA : `GHA_ERR_OK;
        end else begin
          m_dat_poison_reg <= rda_poison || (!pend_single_reg && (pend_err_reg == `GHA_ERR_DATA));
          m_dat_err_reg <= pend_err_reg;
        end
      end
    end
  end

  // beat data, not reset
  always @(posedge clk) begin
    if (beat_arrives) begin
      m_dat_data_reg <= rda_data;
    end
  end

  // queue fill for the high-water mark
  reg [DEPTH_W-1:0] queue_depth_reg;
  wire [DEPTH_W-1:0] immediate_count_wide = {
    {(DEPTH_W - $clog2(IMMEDIATE_DEPTH + 1)) {1'b0}}, immediate_count
  };
  wire [DEPTH_W-1:0] deferred_rsp_count_wide = {
    {(DEPTH_W - $clog2(DEFERRED_DEPTH + 1)) {1'b0}}, deferred_rsp_count
  };
  wire [DEPTH_W-1:0] data_job_count_wide = {
    {(DEPTH_W - $clog2(DEFERRED_DEPTH + 1)) {1'b0}}, data_job_count
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_depth_reg <= {DEPTH_W{1'b0}};
    end else begin
      queue_depth_reg <= immediate_count_wide + deferred_rsp_count_wide + data_job_count_wide;
    end
  end

  // widen ids to the flit fields
  generate
    if (`GHA_HTID_W > TRK_W) begin : g_htid_pad
      assign m_rsp_htid = {{(`GHA_HTID_W - TRK_W) {1'b0}}, m_rsp_trk_reg};
      assign m_dat_htid = {{(`GHA_HTID_W - TRK_W) {1'b0}}, m_dat_trk_reg};
    end else begin : g_htid_full
      assign m_rsp_htid = m_rsp_trk_reg;
      assign m_dat_htid = m_dat_trk_reg;
    end
    if (`GHA_NODE_W > REQ_W) begin : g_tgt_pad
      assign m_rsp_tgt = {{(`GHA_NODE_W - REQ_W) {1'b0}}, m_rsp_tgt_reg};
      assign m_dat_tgt = {{(`GHA_NODE_W - REQ_W) {1'b0}}, m_dat_tgt_reg};
    end else begin : g_tgt_full
      assign m_rsp_tgt = m_rsp_tgt_reg;
      assign m_dat_tgt = m_dat_tgt_reg;
    end
  endgenerate

  assign m_rsp_valid = m_rsp_valid_reg;
  assign m_rsp_opcode = m_rsp_opcode_reg;
  assign m_rsp_txn_id = m_rsp_txn_id_reg;
  assign m_rsp_state = m_rsp_state_reg;
  assign m_rsp_ack_cnt = m_rsp_ack_cnt_reg;
  assign m_rsp_fwd = m_rsp_fwd_reg;
  assign m_rsp_err = m_rsp_err_reg;

  assign m_dat_valid = m_dat_valid_reg;
  assign m_dat_opcode = `GHA_DAT_COMP_DATA;
  assign m_dat_txn_id = m_dat_txn_id_reg;
  assign m_dat_beat = m_dat_beat_reg;
  assign m_dat_data = m_dat_data_reg;
  assign m_dat_poison = m_dat_poison_reg;
  assign m_dat_state = m_dat_state_reg;
  assign m_dat_ack_cnt = m_dat_ack_cnt_reg;
  assign m_dat_err = m_dat_err_reg;

  assign rsp_sent_valid = m_rsp_valid_reg;
  assign rsp_sent_trk = m_rsp_trk_reg;
  assign dat_sent_valid = m_dat_valid_reg && (m_dat_beat_reg || m_dat_single_reg);
  assign dat_sent_trk = m_dat_trk_reg;
  assign queue_depth = queue_depth_reg;
  assign evt_rsp_sent = m_rsp_valid_reg;
  assign evt_dat_sent = m_dat_valid_reg;
  assign evt_comp_stale = m_rsp_valid_reg && (m_rsp_opcode_reg == `GHA_RSP_COMP_STALE);

endmodule

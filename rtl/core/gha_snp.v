// Snoop fan-out and response gather
//
// A snoop job names one tracker, an optional first snoop (a forward, or the owner's clean snoop) and
// a mask of SnpInv targets, and we send the first snoop and then one SnpInv a cycle while snoop
// credits last. Jobs that find the engine busy wait in a table indexed by tracker, behind a queue of
// tracker indices. A stash snoop goes ahead of the job flits, or waits for the last answer of its
// tracker's job, and T's answer to it is reported apart. Every other SnpResp is counted against its
// tracker's expected answers, and snp_done reports the last one.
`include "gha_defs.vh"

module gha_snp #(
    parameter N_REQ = 16,
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,

    // snoop job from the decision
    input wire sj_valid,
    input wire [$clog2(N_TRK)-1:0] sj_trk,
    input wire [`GHA_LINE_W-1:0] sj_line,
    input wire [$clog2(N_REQ)-1:0] sj_req,
    input wire [`GHA_TXN_W-1:0] sj_req_txn,
    input wire sj_fwd_valid,
    input wire [`GHA_SNP_OP_W-1:0] sj_fwd_opcode,
    input wire [$clog2(N_REQ)-1:0] sj_fwd_tgt,
    input wire [N_REQ-1:0] sj_inv_mask,
    input wire [`GHA_SNP_OP_W-1:0] sj_inv_opcode,
    input wire sj_ack_to_req,
    input wire [4:0] sj_home_cnt,

    // stash snoop from the decision
    input wire ss_valid,
    input wire [$clog2(N_TRK)-1:0] ss_trk,
    input wire [`GHA_LINE_W-1:0] ss_line,
    input wire [$clog2(N_REQ)-1:0] ss_tgt,
    input wire [`GHA_SNP_OP_W-1:0] ss_opcode,
    input wire ss_after_job,

    // snoop port
    output wire m_snp_valid,
    output wire [`GHA_SNP_OP_W-1:0] m_snp_opcode,
    output wire [`GHA_NODE_W-1:0] m_snp_tgt,
    output wire [`GHA_HTID_W-1:0] m_snp_htid,
    output wire [`GHA_ADDR_W-1:0] m_snp_addr,
    output wire [`GHA_NODE_W-1:0] m_snp_fwd_id,
    output wire [`GHA_TXN_W-1:0] m_snp_fwd_txn_id,
    output wire m_snp_ack_to_req,
    input wire m_snp_crd_rtn,

    // verilator lint_off UNUSEDSIGNAL
    // online is read by the bound checker only, the decision already leaves offline requesters out
    input wire [N_REQ-1:0] online,
    // verilator lint_on UNUSEDSIGNAL
    input wire sweep_done,

    // response port, inbound
    input wire s_rsp_valid,
    input wire [`GHA_RSP_OP_W-1:0] s_rsp_opcode,
    input wire [`GHA_NODE_W-1:0] s_rsp_src,
    input wire [`GHA_HTID_W-1:0] s_rsp_htid,
    // verilator lint_off UNUSEDSIGNAL
    // the state a snooped cache kept is not needed at the home
    input wire [`GHA_STATE_W-1:0] s_rsp_state,
    // verilator lint_on UNUSEDSIGNAL
    input wire s_rsp_with_data,
    input wire s_rsp_pass_dirty,
    input wire s_rsp_from_buf,
    input wire [`GHA_TXN_W-1:0] s_rsp_txn_id,
    output wire s_rsp_crd_rtn,

    // to the tracker
    output wire snp_done_valid,
    output wire [$clog2(N_TRK)-1:0] snp_done_trk,
    output wire snp_done_from_buf,
    output wire snp_done_pass_dirty,
    output wire snp_done_with_data,
    output wire ack_valid,
    output wire [$clog2(N_TRK)-1:0] ack_trk,
    output wire resp_valid,
    output wire [N_TRK-1:0] resp_one_left,
    output wire stash_rsp_valid,
    output wire [$clog2(N_TRK)-1:0] stash_rsp_trk,
    output wire stash_rsp_pull,
    output wire [`GHA_TXN_W-1:0] stash_rsp_txn,

    // error log and counters
    output wire err_valid,
    output wire [`GHA_ERRC_W-1:0] err_class,
    output wire [$clog2(N_REQ)-1:0] err_src,
    output wire [`GHA_LINE_W-1:0] err_line,
    output wire evt_snp_sent,
    output wire evt_snp_resp,
    output wire evt_fwd,
    output wire evt_stash_snp,
    output wire evt_stash_pull,
    output wire evt_stash_decline,
    output wire [$clog2(N_TRK*N_REQ+1)-1:0] queue_depth
);

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam FLIT_CNT_W = $clog2(N_TRK * N_REQ + 1);
  localparam HOME_CNT_W = 5;
  localparam CRD_W = `GHA_CRD_CNT_W;
  localparam RSP_CRD_W = 4;
  localparam [RSP_CRD_W-1:0] RSP_CREDITS = `GHA_RSP_IN_CREDITS;

  // job table record, bit 0 first
  localparam JOB_LINE_LSB = 0;
  localparam JOB_REQ_LSB = JOB_LINE_LSB + `GHA_LINE_W;
  localparam JOB_TXN_LSB = JOB_REQ_LSB + REQ_W;
  localparam JOB_FWD_VALID_BIT = JOB_TXN_LSB + `GHA_TXN_W;
  localparam JOB_FWD_OP_LSB = JOB_FWD_VALID_BIT + 1;
  localparam JOB_FWD_TGT_LSB = JOB_FWD_OP_LSB + `GHA_SNP_OP_W;
  localparam JOB_INV_MASK_LSB = JOB_FWD_TGT_LSB + REQ_W;
  localparam JOB_INV_OP_LSB = JOB_INV_MASK_LSB + N_REQ;
  localparam JOB_ACK_BIT = JOB_INV_OP_LSB + `GHA_SNP_OP_W;
  localparam JOB_W = JOB_ACK_BIT + 1;

  // fan-out engine

  reg cur_valid_reg;
  reg [TRK_W-1:0] cur_trk_reg;
  reg [`GHA_LINE_W-1:0] cur_line_reg;
  reg [REQ_W-1:0] cur_req_reg;
  reg [`GHA_TXN_W-1:0] cur_txn_reg;
  reg cur_fwd_valid_reg;
  reg [`GHA_SNP_OP_W-1:0] cur_fwd_opcode_reg;
  reg [REQ_W-1:0] cur_fwd_tgt_reg;
  reg [N_REQ-1:0] cur_inv_mask_reg;
  reg [`GHA_SNP_OP_W-1:0] cur_inv_opcode_reg;
  reg cur_ack_to_req_reg;

  reg rd_pending_reg;
  reg [TRK_W-1:0] rd_trk_reg;
  reg [CRD_W-1:0] credit_reg;

  reg m_snp_valid_reg;
  reg [`GHA_SNP_OP_W-1:0] m_snp_opcode_reg;
  reg [REQ_W-1:0] m_snp_tgt_reg;
  reg [TRK_W-1:0] m_snp_htid_reg;
  reg [`GHA_LINE_W-1:0] m_snp_line_reg;
  reg [REQ_W-1:0] m_snp_fwd_id_reg;
  reg [`GHA_TXN_W-1:0] m_snp_fwd_txn_reg;
  reg m_snp_ack_to_req_reg;

  wire queue_empty;
  // verilator lint_off UNUSEDSIGNAL
  // a tracker has at most one job waiting, so the queue cannot fill (the checker watches it)
  wire queue_full;
  // the mark counts flits, not jobs
  wire [$clog2(N_TRK+1)-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL
  wire [TRK_W-1:0] queue_head;
  wire [JOB_W-1:0] table_rd_data;

  // stash snoops
  reg [N_TRK-1:0] stash_held_reg;
  reg [N_TRK-1:0] stash_ready_reg;
  reg [N_TRK-1:0] stash_wait_reg;
  reg [N_TRK*REQ_W-1:0] stash_tgt_reg;
  reg [N_TRK-1:0] stash_shared_reg;
  reg st_rd_reg;
  reg [TRK_W-1:0] st_trk_reg;
  wire [`GHA_LINE_W-1:0] st_line;
  reg ss_valid_reg;
  reg done_valid_reg;
  reg [TRK_W-1:0] done_trk_reg;
  integer trk;
  integer index;

  wire credit_any = (credit_reg != {CRD_W{1'b0}});
  wire ss_direct = ss_valid && !ss_after_job;

  // source of this cycle's flit: current job, job read from the table, or the new job itself
  wire use_bypass = sj_valid && !cur_valid_reg && !rd_pending_reg && queue_empty;
  wire src_valid = cur_valid_reg || rd_pending_reg || use_bypass;

  reg [TRK_W-1:0] src_trk;
  reg [`GHA_LINE_W-1:0] src_line;
  reg [REQ_W-1:0] src_req;
  reg [`GHA_TXN_W-1:0] src_txn;
  reg src_fwd_valid;
  reg [`GHA_SNP_OP_W-1:0] src_fwd_opcode;
  reg [REQ_W-1:0] src_fwd_tgt;
  reg [N_REQ-1:0] src_inv_mask;
  reg [`GHA_SNP_OP_W-1:0] src_inv_opcode;
  reg src_ack_to_req;

  always @(*) begin
    if (cur_valid_reg) begin
      src_trk = cur_trk_reg;
      src_line = cur_line_reg;
      src_req = cur_req_reg;
      src_txn = cur_txn_reg;
      src_fwd_valid = cur_fwd_valid_reg;
      src_fwd_opcode = cur_fwd_opcode_reg;
      src_fwd_tgt = cur_fwd_tgt_reg;
      src_inv_mask = cur_inv_mask_reg;
      src_inv_opcode = cur_inv_opcode_reg;
      src_ack_to_req = cur_ack_to_req_reg;
    end else if (rd_pending_reg) begin
      src_trk = rd_trk_reg;
      src_line = table_rd_data[JOB_LINE_LSB+:`GHA_LINE_W];
      src_req = table_rd_data[JOB_REQ_LSB+:REQ_W];
      src_txn = table_rd_data[JOB_TXN_LSB+:`GHA_TXN_W];
      src_fwd_valid = table_rd_data[JOB_FWD_VALID_BIT];
      src_fwd_opcode = table_rd_data[JOB_FWD_OP_LSB+:`GHA_SNP_OP_W];
      src_fwd_tgt = table_rd_data[JOB_FWD_TGT_LSB+:REQ_W];
      src_inv_mask = table_rd_data[JOB_INV_MASK_LSB+:N_REQ];
      src_inv_opcode = table_rd_data[JOB_INV_OP_LSB+:`GHA_SNP_OP_W];
      src_ack_to_req = table_rd_data[JOB_ACK_BIT];
    end else begin
      src_trk = sj_trk;
      src_line = sj_line;
      src_req = sj_req;
      src_txn = sj_req_txn;
      src_fwd_valid = sj_fwd_valid;
      src_fwd_opcode = sj_fwd_opcode;
      src_fwd_tgt = sj_fwd_tgt;
      src_inv_mask = sj_inv_mask;
      src_inv_opcode = sj_inv_opcode;
      src_ack_to_req = sj_ack_to_req;
    end
  end

  // lowest invalidation target
  reg [REQ_W-1:0] inv_tgt;
  reg [N_REQ-1:0] inv_onehot;
  integer req;
  always @(*) begin
    inv_tgt = {REQ_W{1'b0}};
    inv_onehot = {N_REQ{1'b0}};
    for (req = N_REQ - 1; req >= 0; req = req - 1) begin
      if (src_inv_mask[req]) begin
        inv_tgt = req[REQ_W-1:0];
        inv_onehot = {{(N_REQ - 1) {1'b0}}, 1'b1} << req;
      end
    end
  end

  // Flit pick. A stash snoop from the decision goes first. A stored one yields only to a job that
  // bypasses an idle engine, so that a stash never delays the first snoop of a handed-off successor.
  wire send_ss = ss_direct && credit_any;
  wire send_st = st_rd_reg && credit_any && !ss_direct && !use_bypass;
  wire src_any = src_fwd_valid || (|src_inv_mask);
  wire send_job = src_valid && src_any && credit_any && !send_ss && !send_st;
  // the same as any of the three, with the stash port as one input of the final OR
  wire send = credit_any && (ss_direct || (st_rd_reg && !use_bypass) || (src_valid && src_any));
  wire send_fwd = send_job && src_fwd_valid;
  wire send_inv = send_job && !src_fwd_valid;

  wire rest_fwd_valid = src_fwd_valid && !send_fwd;
  wire [N_REQ-1:0] rest_inv_mask = send_inv ? (src_inv_mask & ~inv_onehot) : src_inv_mask;
  // send_job settles late, behind the stash port, so it only selects between the rest of the job
  // after a flit and the whole job.
  wire sent_rest_any = src_fwd_valid ? (|src_inv_mask) : (|(src_inv_mask & ~inv_onehot));
  wire cur_valid_next = src_valid && (send_job ? sent_rest_any : src_any);

  // The table is read only while the queue holds a job, and then no new job can bypass it, so the
  // read decision looks at the held job alone. That keeps the job port off the queue pointers.
  wire held_valid = cur_valid_reg || rd_pending_reg;
  wire held_fwd_valid = cur_valid_reg ? cur_fwd_valid_reg : table_rd_data[JOB_FWD_VALID_BIT];
  wire [N_REQ-1:0] held_inv_mask =
      cur_valid_reg ? cur_inv_mask_reg : table_rd_data[JOB_INV_MASK_LSB+:N_REQ];

  reg held_inv_many;
  reg held_inv_seen;
  always @(*) begin
    held_inv_many = 1'b0;
    held_inv_seen = 1'b0;
    for (req = 0; req < N_REQ; req = req + 1) begin
      held_inv_many = held_inv_many || (held_inv_mask[req] && held_inv_seen);
      held_inv_seen = held_inv_seen || held_inv_mask[req];
    end
  end

  wire held_send = credit_any;
  wire held_rest_any = held_send ? (held_fwd_valid ? held_inv_seen : held_inv_many)
                                 : (held_fwd_valid || held_inv_seen);

  // The read decision ignores the stash flits as well. When a stash snoop takes the cycle of a held
  // job's last flit, that flit stays in the current job and the job just read waits in the table's
  // read data, which holds until the next read. The next read waits until then.
  wire rd_waits = rd_pending_reg && cur_valid_reg;

  // Stored stash pick, one at a time from the stash line store, round robin from the tracker after
  // the last one picked. The lowest candidate is found in two levels, first its group of eight
  // trackers and then its place in the group, and the trackers above it are kept as a mask for the
  // next pick. Synthesis built the carry of an increment over every tracker as a ripple chain, and
  // that and a compare with the last index picked missed the clock.
  localparam ST_GROUP_W = 3;
  localparam ST_GROUP = 1 << ST_GROUP_W;
  localparam ST_GROUPS = N_TRK / ST_GROUP;

  reg [N_TRK-1:0] st_above_reg;
  reg [N_TRK-1:0] st_above_next;
  reg [ST_GROUPS-1:0] st_group_any;
  reg [ST_GROUPS-1:0] st_group_first;
  reg [ST_GROUP-1:0] st_group_bits;
  reg [ST_GROUP-1:0] st_bit_first;
  reg [N_TRK-1:0] st_grant;
  reg [TRK_W-1:0] st_pick_trk;
  integer group;
  integer place;

  wire [N_TRK-1:0] st_above_ready = stash_ready_reg & st_above_reg;
  wire [N_TRK-1:0] st_candidates = (|st_above_ready) ? st_above_ready : stash_ready_reg;
  wire st_pick = (|stash_ready_reg) && !st_rd_reg;

  always @(*) begin
    for (group = 0; group < ST_GROUPS; group = group + 1) begin
      st_group_any[group] = |st_candidates[group*ST_GROUP+:ST_GROUP];
    end
    st_group_bits = {ST_GROUP{1'b0}};
    for (group = 0; group < ST_GROUPS; group = group + 1) begin
      st_group_first[group] = st_group_any[group]
          && !(|(st_group_any & ((1 << group) - 1)));
      st_group_bits = st_group_bits
          | (st_candidates[group*ST_GROUP+:ST_GROUP] & {ST_GROUP{st_group_first[group]}});
    end
    for (place = 0; place < ST_GROUP; place = place + 1) begin
      st_bit_first[place] = st_group_bits[place] && !(|(st_group_bits & ((1 << place) - 1)));
    end
    st_pick_trk = {TRK_W{1'b0}};
    for (group = 0; group < ST_GROUPS; group = group + 1) begin
      if (st_group_first[group]) st_pick_trk = st_pick_trk | (group[TRK_W-1:0] << ST_GROUP_W);
    end
    for (place = 0; place < ST_GROUP; place = place + 1) begin
      if (st_bit_first[place]) st_pick_trk = st_pick_trk | place[TRK_W-1:0];
    end
    for (index = 0; index < N_TRK; index = index + 1) begin
      st_grant[index] = st_group_first[index/ST_GROUP] && st_bit_first[index%ST_GROUP];
      st_above_next[index] = (|(st_group_first & ((1 << (index / ST_GROUP)) - 1)))
          || (st_group_first[index/ST_GROUP] && (|(st_bit_first & ((1 << (index % ST_GROUP)) - 1))));
    end
  end

  wire start_read = !queue_empty && !rd_waits && !(held_valid && held_rest_any);
  wire queue_push = sj_valid && !use_bypass;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_reg  <= 1'b0;
      rd_pending_reg <= 1'b0;
    end else begin
      cur_valid_reg  <= cur_valid_next;
      rd_pending_reg <= start_read || rd_waits;
    end
  end

  always @(posedge clk) begin
    if (src_valid) begin
      cur_trk_reg <= src_trk;
      cur_line_reg <= src_line;
      cur_req_reg <= src_req;
      cur_txn_reg <= src_txn;
      cur_fwd_valid_reg <= rest_fwd_valid;
      cur_fwd_opcode_reg <= src_fwd_opcode;
      cur_fwd_tgt_reg <= src_fwd_tgt;
      cur_inv_mask_reg <= rest_inv_mask;
      cur_inv_opcode_reg <= src_inv_opcode;
      cur_ack_to_req_reg <= src_ack_to_req;
    end
    if (start_read) begin
      rd_trk_reg <= queue_head;
    end
  end

  // snoop output register
  always @(posedge clk) begin
    if (!rst_n) begin
      m_snp_valid_reg <= 1'b0;
    end else begin
      m_snp_valid_reg <= send;
    end
  end

  wire [REQ_W-1:0] st_tgt = stash_tgt_reg[st_trk_reg*REQ_W+:REQ_W];
  wire [`GHA_SNP_OP_W-1:0] st_opcode =
      stash_shared_reg[st_trk_reg] ? `GHA_SNP_STASH_SHARED : `GHA_SNP_STASH_UNIQUE;

  // Only a forward, and a SnpInv with acks to the requester, name the requester and its txn_id.
  // Every other snoop of a job leaves both fields at 0.
  wire src_fwd_names = (src_fwd_opcode == `GHA_SNP_FWD_SHARED) || (src_fwd_opcode == `GHA_SNP_FWD_UNIQUE);
  wire src_inv_names = src_ack_to_req && (src_inv_opcode == `GHA_SNP_INV);
  wire src_names_req = src_fwd_valid ? src_fwd_names : src_inv_names;

  always @(posedge clk) begin
    if (send_ss) begin
      m_snp_opcode_reg <= ss_opcode;
      m_snp_tgt_reg <= ss_tgt;
      m_snp_htid_reg <= ss_trk;
      m_snp_line_reg <= ss_line;
      m_snp_fwd_id_reg <= {REQ_W{1'b0}};
      m_snp_fwd_txn_reg <= {`GHA_TXN_W{1'b0}};
      m_snp_ack_to_req_reg <= 1'b0;
    end else if (send_st) begin
      m_snp_opcode_reg <= st_opcode;
      m_snp_tgt_reg <= st_tgt;
      m_snp_htid_reg <= st_trk_reg;
      m_snp_line_reg <= st_line;
      m_snp_fwd_id_reg <= {REQ_W{1'b0}};
      m_snp_fwd_txn_reg <= {`GHA_TXN_W{1'b0}};
      m_snp_ack_to_req_reg <= 1'b0;
    end else if (send) begin
      m_snp_opcode_reg <= src_fwd_valid ? src_fwd_opcode : src_inv_opcode;
      m_snp_tgt_reg <= src_fwd_valid ? src_fwd_tgt : inv_tgt;
      m_snp_htid_reg <= src_trk;
      m_snp_line_reg <= src_line;
      m_snp_fwd_id_reg <= src_names_req ? src_req : {REQ_W{1'b0}};
      m_snp_fwd_txn_reg <= src_names_req ? src_txn : {`GHA_TXN_W{1'b0}};
      m_snp_ack_to_req_reg <= !src_fwd_valid && src_inv_names;
    end
  end

  assign m_snp_valid = m_snp_valid_reg;
  assign m_snp_opcode = m_snp_opcode_reg;
  assign m_snp_tgt = {{(`GHA_NODE_W - REQ_W) {1'b0}}, m_snp_tgt_reg};
  assign m_snp_htid = {{(`GHA_HTID_W - TRK_W) {1'b0}}, m_snp_htid_reg};
  assign m_snp_addr = {m_snp_line_reg, {`GHA_OFFSET_W{1'b0}}};
  assign m_snp_fwd_id = {{(`GHA_NODE_W - REQ_W) {1'b0}}, m_snp_fwd_id_reg};
  assign m_snp_fwd_txn_id = m_snp_fwd_txn_reg;
  assign m_snp_ack_to_req = m_snp_ack_to_req_reg;

  // snoop credits
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= {CRD_W{1'b0}};
    end else if (m_snp_crd_rtn && !send) begin
      credit_reg <= credit_reg + 1'b1;
    end else if (send && !m_snp_crd_rtn) begin
      credit_reg <= credit_reg - 1'b1;
    end
  end

  // waiting jobs
  gha_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(N_TRK)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(queue_push),
      .push_data(sj_trk),
      .pop(start_read),
      .pop_data(queue_head),
      .empty(queue_empty),
      .full(queue_full),
      .count(queue_count)
  );

  wire [JOB_W-1:0] sj_record = {
    sj_ack_to_req,
    sj_inv_opcode,
    sj_inv_mask,
    sj_fwd_tgt,
    sj_fwd_opcode,
    sj_fwd_valid,
    sj_req_txn,
    sj_req,
    sj_line
  };

  gha_ram_1r1w #(
      .DEPTH(N_TRK),
      .WIDTH(JOB_W)
  ) u_job_table (
      .clk(clk),
      .wr_en(queue_push),
      .wr_addr(sj_trk),
      .wr_data(sj_record),
      .rd_en(start_read),
      .rd_addr(queue_head),
      .rd_data(table_rd_data)
  );

  // A stash snoop that cannot leave at once keeps its line in a store of its own. A victim recall
  // gives its job to another tracker in the stash's decision, so the job table's write port can be
  // taken by that job in the same cycle.
  wire ss_keep = ss_valid && !send_ss;

  gha_ram_1r1w #(
      .DEPTH(N_TRK),
      .WIDTH(`GHA_LINE_W)
  ) u_stash_lines (
      .clk(clk),
      .wr_en(ss_keep),
      .wr_addr(ss_trk),
      .wr_data(ss_line),
      .rd_en(st_pick),
      .rd_addr(st_pick_trk),
      .rd_data(st_line)
  );

  // stash snoops held for their job and ready to send
  wire held_done = done_valid_reg && stash_held_reg[done_trk_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      st_rd_reg <= 1'b0;
    end else if (st_pick) begin
      st_rd_reg <= 1'b1;
    end else if (send_st) begin
      st_rd_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      st_above_reg <= {{(N_TRK - 1) {1'b1}}, 1'b0};
    end else if (st_pick) begin
      st_above_reg <= st_above_next;
    end
  end

  always @(posedge clk) begin
    if (st_pick) begin
      st_trk_reg <= st_pick_trk;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stash_held_reg  <= {N_TRK{1'b0}};
      stash_ready_reg <= {N_TRK{1'b0}};
    end else begin
      for (trk = 0; trk < N_TRK; trk = trk + 1) begin
        if (ss_valid && ss_after_job && (ss_trk == trk[TRK_W-1:0])) begin
          stash_held_reg[trk] <= 1'b1;
        end else if (held_done && (done_trk_reg == trk[TRK_W-1:0])) begin
          stash_held_reg[trk] <= 1'b0;
        end
        if ((ss_direct && !credit_any && (ss_trk == trk[TRK_W-1:0]))
            || (held_done && (done_trk_reg == trk[TRK_W-1:0]))) begin
          stash_ready_reg[trk] <= 1'b1;
        end else if (st_pick && st_grant[trk]) begin
          stash_ready_reg[trk] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (trk = 0; trk < N_TRK; trk = trk + 1) begin
      if (ss_valid && (ss_trk == trk[TRK_W-1:0])) begin
        stash_tgt_reg[trk*REQ_W+:REQ_W] <= ss_tgt;
        stash_shared_reg[trk] <= (ss_opcode == `GHA_SNP_STASH_SHARED);
      end
    end
  end

  // Flits waiting, for the high-water mark. Jobs and sent flits are both counted one cycle late,
  // so the level never dips below zero when a bypassed flit leaves in its job's own cycle.
  reg job_valid_reg;
  reg job_fwd_reg;
  reg [N_REQ-1:0] job_inv_mask_reg;
  reg [FLIT_CNT_W-1:0] flits_waiting_reg;
  reg [FLIT_CNT_W-1:0] job_flits;

  always @(*) begin
    job_flits = {{(FLIT_CNT_W - 1) {1'b0}}, job_fwd_reg};
    for (req = 0; req < N_REQ; req = req + 1) begin
      job_flits = job_flits + {{(FLIT_CNT_W - 1) {1'b0}}, job_inv_mask_reg[req]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_reg <= 1'b0;
      ss_valid_reg <= 1'b0;
      flits_waiting_reg <= {FLIT_CNT_W{1'b0}};
    end else begin
      job_valid_reg <= sj_valid;
      ss_valid_reg <= ss_valid;
      flits_waiting_reg <= flits_waiting_reg
          + (job_valid_reg ? job_flits : {FLIT_CNT_W{1'b0}})
          + {{(FLIT_CNT_W - 1) {1'b0}}, ss_valid_reg}
          - {{(FLIT_CNT_W - 1) {1'b0}}, m_snp_valid_reg};
    end
  end

  always @(posedge clk) begin
    if (sj_valid) begin
      job_fwd_reg <= sj_fwd_valid;
      job_inv_mask_reg <= sj_inv_mask;
    end
  end

  assign queue_depth = flits_waiting_reg;
  assign evt_snp_sent = m_snp_valid_reg;
  assign evt_fwd = m_snp_valid_reg
      && ((m_snp_opcode_reg == `GHA_SNP_FWD_SHARED) || (m_snp_opcode_reg == `GHA_SNP_FWD_UNIQUE));
  assign evt_stash_snp = m_snp_valid_reg && ((m_snp_opcode_reg == `GHA_SNP_STASH_UNIQUE)
      || (m_snp_opcode_reg == `GHA_SNP_STASH_SHARED));

  // response gather

  reg [N_TRK*HOME_CNT_W-1:0] expect_cnt_reg;
  reg [N_TRK-1:0] from_buf_reg;
  reg [N_TRK-1:0] pass_dirty_reg;
  reg [N_TRK-1:0] with_data_reg;

  reg done_from_buf_reg;
  reg done_pass_dirty_reg;
  reg done_with_data_reg;

  reg err_valid_reg;
  reg [REQ_W-1:0] err_src_reg;
  reg resp_evt_reg;
  reg pull_evt_reg;
  reg decline_evt_reg;

  reg stash_rsp_valid_reg;
  reg [TRK_W-1:0] stash_rsp_trk_reg;
  reg stash_rsp_pull_reg;
  reg [`GHA_TXN_W-1:0] stash_rsp_txn_reg;


  reg [RSP_CRD_W-1:0] rsp_crd_owed_reg;
  reg rsp_crd_granted_reg;
  reg rsp_crd_rtn_reg;

  wire [TRK_W-1:0] rsp_trk = s_rsp_htid[TRK_W-1:0];
  wire rsp_trk_ok;
  generate
    if (`GHA_HTID_W > TRK_W) begin : g_htid_range
      assign rsp_trk_ok = (s_rsp_htid[`GHA_HTID_W-1:TRK_W] == {(`GHA_HTID_W - TRK_W) {1'b0}});
    end else begin : g_htid_full
      assign rsp_trk_ok = 1'b1;
    end
  endgenerate

  wire rsp_src_ok;
  generate
    if (`GHA_NODE_W > REQ_W) begin : g_src_range
      assign rsp_src_ok = (s_rsp_src[`GHA_NODE_W-1:REQ_W] == {(`GHA_NODE_W - REQ_W) {1'b0}});
    end else begin : g_src_full
      assign rsp_src_ok = 1'b1;
    end
  endgenerate

  wire is_snp_resp = (s_rsp_opcode == `GHA_RSP_SNP_RESP);
  wire is_comp_ack = (s_rsp_opcode == `GHA_RSP_COMP_ACK);
  wire is_pull = (s_rsp_opcode == `GHA_RSP_SNP_RESP_PULL);
  wire [HOME_CNT_W-1:0] rsp_cnt = expect_cnt_reg[rsp_trk*HOME_CNT_W+:HOME_CNT_W];
  wire rsp_expected = rsp_trk_ok && (rsp_cnt != {HOME_CNT_W{1'b0}});

  // An answer from T to a tracker that awaits T's stash answer belongs to the stash. Each entry
  // compares the source with its own T, so only the one-hot HTID select follows the port.
  reg [N_TRK-1:0] rsp_entry;
  reg [N_TRK-1:0] stash_from_tgt;
  integer entry;
  always @(*) begin
    for (entry = 0; entry < N_TRK; entry = entry + 1) begin
      rsp_entry[entry] = rsp_trk_ok && (rsp_trk == entry[TRK_W-1:0]);
      stash_from_tgt[entry] = rsp_src_ok && stash_wait_reg[entry]
          && (stash_tgt_reg[entry*REQ_W+:REQ_W] == s_rsp_src[REQ_W-1:0]);
    end
  end

  wire stash_match = |(rsp_entry & stash_from_tgt);
  wire stash_answer = is_pull || (is_snp_resp && !s_rsp_with_data);
  wire stash_take = s_rsp_valid && stash_match && stash_answer;

  wire resp_take = s_rsp_valid && is_snp_resp && rsp_expected && !stash_match;
  wire resp_last = resp_take && (rsp_cnt == {{(HOME_CNT_W - 1) {1'b0}}, 1'b1});
  wire ack_take = s_rsp_valid && is_comp_ack && rsp_trk_ok;
  wire rsp_bad = s_rsp_valid && !resp_take && !ack_take && !stash_take;

  // An entry counts its own answers from its own count, so the port only
  // decodes the HTID and no count passes through the 128-way select.
  wire rsp_snp_any = s_rsp_valid && is_snp_resp;
  wire rsp_snp = rsp_snp_any && rsp_trk_ok && !stash_match;
  reg [N_TRK-1:0] entry_take;
  always @(*) begin
    for (entry = 0; entry < N_TRK; entry = entry + 1) begin
      entry_take[entry] = rsp_snp_any && rsp_entry[entry] && !stash_from_tgt[entry] &&
          (expect_cnt_reg[entry*HOME_CNT_W+:HOME_CNT_W] != {HOME_CNT_W{1'b0}});
    end
  end

  // T's answer awaited from the cycle after the stash flit until it comes
  always @(posedge clk) begin
    if (!rst_n) begin
      stash_wait_reg <= {N_TRK{1'b0}};
    end else begin
      for (trk = 0; trk < N_TRK; trk = trk + 1) begin
        if (evt_stash_snp && (m_snp_htid_reg == trk[TRK_W-1:0])) begin
          stash_wait_reg[trk] <= 1'b1;
        end else if (s_rsp_valid && stash_answer && rsp_entry[trk] && stash_from_tgt[trk]) begin
          stash_wait_reg[trk] <= 1'b0;
        end
      end
    end
  end

  // expected answers a tracker; a new job overwrites its tracker's entry
  always @(posedge clk) begin
    if (!rst_n) begin
      expect_cnt_reg <= {(N_TRK * HOME_CNT_W) {1'b0}};
    end else begin
      for (trk = 0; trk < N_TRK; trk = trk + 1) begin
        if (sj_valid && (sj_trk == trk[TRK_W-1:0])) begin
          expect_cnt_reg[trk*HOME_CNT_W+:HOME_CNT_W] <= sj_home_cnt;
        end else if (entry_take[trk]) begin
          expect_cnt_reg[trk*HOME_CNT_W+:HOME_CNT_W] <=
              expect_cnt_reg[trk*HOME_CNT_W+:HOME_CNT_W] - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (trk = 0; trk < N_TRK; trk = trk + 1) begin
      if (sj_valid && (sj_trk == trk[TRK_W-1:0])) begin
        from_buf_reg[trk]   <= 1'b0;
        pass_dirty_reg[trk] <= 1'b0;
        with_data_reg[trk]  <= 1'b0;
      end else if (entry_take[trk]) begin
        from_buf_reg[trk]   <= from_buf_reg[trk] | s_rsp_from_buf;
        pass_dirty_reg[trk] <= pass_dirty_reg[trk] | s_rsp_pass_dirty;
        with_data_reg[trk]  <= with_data_reg[trk] | s_rsp_with_data;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      err_valid_reg  <= 1'b0;
      resp_evt_reg   <= 1'b0;
      pull_evt_reg   <= 1'b0;
      decline_evt_reg <= 1'b0;
      stash_rsp_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= resp_last;
      err_valid_reg  <= rsp_bad;
      resp_evt_reg   <= rsp_snp_any;
      pull_evt_reg   <= s_rsp_valid && is_pull;
      decline_evt_reg <= stash_take && is_snp_resp;
      stash_rsp_valid_reg <= stash_take;
    end
  end

  always @(posedge clk) begin
    if (stash_take) begin
      stash_rsp_trk_reg  <= rsp_trk;
      stash_rsp_pull_reg <= is_pull;
      stash_rsp_txn_reg  <= s_rsp_txn_id;
    end
  end

  always @(posedge clk) begin
    if (resp_last) begin
      done_trk_reg <= rsp_trk;
      done_from_buf_reg <= from_buf_reg[rsp_trk] | s_rsp_from_buf;
      done_pass_dirty_reg <= pass_dirty_reg[rsp_trk] | s_rsp_pass_dirty;
      done_with_data_reg <= with_data_reg[rsp_trk] | s_rsp_with_data;
    end
    if (rsp_bad) begin
      err_src_reg <= s_rsp_src[REQ_W-1:0];
    end
  end

  assign snp_done_valid = done_valid_reg;
  assign snp_done_trk = done_trk_reg;
  assign snp_done_from_buf = done_from_buf_reg;
  assign snp_done_pass_dirty = done_pass_dirty_reg;
  assign snp_done_with_data = done_with_data_reg;

  // CompAck and SnpResp go on in the port cycle so that a handoff can issue
  // at once. ack_trk carries the HTID of either, and resp_one_left flags the
  // entries whose next SnpResp is their last.
  assign ack_valid = ack_take;
  assign ack_trk = rsp_trk;
  assign resp_valid = rsp_snp;
  genvar g;
  generate
    for (g = 0; g < N_TRK; g = g + 1) begin : g_one_left
      assign resp_one_left[g] =
          (expect_cnt_reg[g*HOME_CNT_W+:HOME_CNT_W] == {{(HOME_CNT_W - 1) {1'b0}}, 1'b1});
    end
  endgenerate

  assign err_valid = err_valid_reg;
  assign err_class = `GHA_ERRC_UNEXPECTED_RSP;
  assign err_src = err_src_reg;
  assign err_line = {`GHA_LINE_W{1'b0}};
  assign evt_snp_resp = resp_evt_reg;
  assign evt_stash_pull = pull_evt_reg;

  // Response credits. Every flit is consumed in its port cycle, so one credit goes back for each,
  // after the first grant of eight at the end of the reset sweep.
  wire rsp_crd_grant = sweep_done && !rsp_crd_granted_reg;
  wire rsp_crd_pulse = (rsp_crd_owed_reg != {RSP_CRD_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_crd_owed_reg <= {RSP_CRD_W{1'b0}};
      rsp_crd_granted_reg <= 1'b0;
      rsp_crd_rtn_reg <= 1'b0;
    end else begin
      rsp_crd_owed_reg <= rsp_crd_owed_reg
          + (rsp_crd_grant ? RSP_CREDITS : {RSP_CRD_W{1'b0}})
          + {{(RSP_CRD_W - 1) {1'b0}}, s_rsp_valid}
          - {{(RSP_CRD_W - 1) {1'b0}}, rsp_crd_pulse};
      rsp_crd_granted_reg <= rsp_crd_granted_reg | sweep_done;
      rsp_crd_rtn_reg <= rsp_crd_pulse;
    end
  end

  assign s_rsp_crd_rtn = rsp_crd_rtn_reg;

  assign stash_rsp_valid = stash_rsp_valid_reg;
  assign stash_rsp_trk = stash_rsp_trk_reg;
  assign stash_rsp_pull = stash_rsp_pull_reg;
  assign stash_rsp_txn = stash_rsp_txn_reg;
  assign evt_stash_decline = decline_evt_reg;

endmodule

// Unit testbench of the snoop fan-out and response gather
`include "gha_defs.vh"

module tb_snp;

`ifdef GHA_LARGE
  parameter N_REQ = 16;
  parameter N_TRK = 128;
`else
  parameter N_REQ = 4;
  parameter N_TRK = 32;
`endif
  parameter CYCLES = 20000;

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic sj_valid;
  logic [TRK_W-1:0] sj_trk;
  logic [`GHA_LINE_W-1:0] sj_line;
  logic [REQ_W-1:0] sj_req;
  logic [`GHA_TXN_W-1:0] sj_req_txn;
  logic sj_fwd_valid;
  logic [`GHA_SNP_OP_W-1:0] sj_fwd_opcode;
  logic [REQ_W-1:0] sj_fwd_tgt;
  logic [N_REQ-1:0] sj_inv_mask;
  logic [`GHA_SNP_OP_W-1:0] sj_inv_opcode;
  logic sj_ack_to_req;
  logic [4:0] sj_home_cnt;
  logic ss_valid;
  logic [TRK_W-1:0] ss_trk;
  logic [`GHA_LINE_W-1:0] ss_line;
  logic [REQ_W-1:0] ss_tgt;
  logic [`GHA_SNP_OP_W-1:0] ss_opcode;
  logic ss_after_job;
  logic m_snp_valid;
  logic [`GHA_SNP_OP_W-1:0] m_snp_opcode;
  logic [`GHA_NODE_W-1:0] m_snp_tgt;
  logic [`GHA_HTID_W-1:0] m_snp_htid;
  logic [`GHA_ADDR_W-1:0] m_snp_addr;
  logic [`GHA_NODE_W-1:0] m_snp_fwd_id;
  logic [`GHA_TXN_W-1:0] m_snp_fwd_txn_id;
  logic m_snp_ack_to_req;
  logic m_snp_crd_rtn;
  logic [N_REQ-1:0] online;
  logic sweep_done;
  logic s_rsp_valid;
  logic [`GHA_RSP_OP_W-1:0] s_rsp_opcode;
  logic [`GHA_NODE_W-1:0] s_rsp_src;
  logic [`GHA_HTID_W-1:0] s_rsp_htid;
  logic [`GHA_STATE_W-1:0] s_rsp_state;
  logic s_rsp_with_data;
  logic s_rsp_pass_dirty;
  logic s_rsp_from_buf;
  logic [`GHA_TXN_W-1:0] s_rsp_txn_id;
  logic s_rsp_crd_rtn;
  logic snp_done_valid;
  logic [TRK_W-1:0] snp_done_trk;
  logic snp_done_from_buf;
  logic snp_done_pass_dirty;
  logic snp_done_with_data;
  logic ack_valid;
  logic [TRK_W-1:0] ack_trk;
  logic err_valid;
  logic [`GHA_ERRC_W-1:0] err_class;
  logic [REQ_W-1:0] err_src;
  logic [`GHA_LINE_W-1:0] err_line;
  logic evt_snp_sent;
  logic evt_snp_resp;
  logic evt_fwd;
  logic evt_stash_snp;
  logic evt_stash_pull;
  logic evt_stash_decline;
  logic stash_rsp_valid;
  logic [TRK_W-1:0] stash_rsp_trk;
  logic stash_rsp_pull;
  logic [`GHA_TXN_W-1:0] stash_rsp_txn;
  logic [$clog2(N_TRK*N_REQ+1)-1:0] queue_depth;

  gha_snp #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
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
      .online(online),
      .sweep_done(sweep_done),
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
      .err_valid(err_valid),
      .err_class(err_class),
      .err_src(err_src),
      .err_line(err_line),
      .evt_snp_sent(evt_snp_sent),
      .evt_snp_resp(evt_snp_resp),
      .evt_fwd(evt_fwd),
      .evt_stash_snp(evt_stash_snp),
      .evt_stash_pull(evt_stash_pull),
      .evt_stash_decline(evt_stash_decline),
      .queue_depth(queue_depth)
  );

  // expected flits in send order
  typedef struct packed {
    logic [`GHA_SNP_OP_W-1:0] opcode;
    logic [REQ_W-1:0] tgt;
    logic [TRK_W-1:0] trk;
    logic [`GHA_LINE_W-1:0] line;
    logic [REQ_W-1:0] req;
    logic [`GHA_TXN_W-1:0] txn;
    logic ack_to_req;
  } flit_t;

  // answer kinds
  localparam logic [1:0] ANS_JOB = 2'd0;
  localparam logic [1:0] ANS_PULL = 2'd1;
  localparam logic [1:0] ANS_DECLINE = 2'd2;
  localparam logic [1:0] ANS_STASH_DATA = 2'd3;

  typedef struct packed {
    logic [TRK_W-1:0] trk;
    logic [REQ_W-1:0] src;
    logic with_data;
    logic pass_dirty;
    logic from_buf;
    logic [1:0] kind;
    logic [`GHA_TXN_W-1:0] txn;
    int unsigned due;
  } resp_t;

  // stash state a tracker
  localparam int ST_NONE = 0;
  localparam int ST_GIVEN = 1;
  localparam int ST_AWAITED = 2;
  int st_state[N_TRK];
  logic [REQ_W-1:0] st_tgt[N_TRK];
  logic [`GHA_SNP_OP_W-1:0] st_op[N_TRK];
  logic [`GHA_LINE_W-1:0] st_line[N_TRK];
  logic st_after_job[N_TRK];
  int unsigned stash_unsent = 0;
  int unsigned stash_given = 0;
  int unsigned stash_after_job_given = 0;
  int unsigned stash_alone_given = 0;
  int unsigned stash_stored = 0;
  int unsigned stash_beside_recall = 0;
  int unsigned stash_kept_beside_queued = 0;
  int unsigned stash_flits = 0;
  int unsigned stash_bypass_checked = 0;
  int unsigned stash_pulls = 0;
  int unsigned stash_declines = 0;
  int unsigned stash_data_errors = 0;
  int unsigned stray_pulls = 0;
  int unsigned stash_reports = 0;
  int unsigned stash_events = 0;
  int unsigned decline_events = 0;
  int unsigned pull_events = 0;
  int unsigned pulls_sent = 0;
  int unsigned declines_sent = 0;

  flit_t flits_expected[$];
  resp_t resp_pending[$];
  int unsigned flits_left[N_TRK];  // flits of a tracker not yet sent
  int unsigned answers_left[N_TRK];  // home-directed answers not yet delivered
  int unsigned count_left[N_TRK];  // answers the DUT should still count
  logic [2:0] flags_model[N_TRK];

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned jobs_sent = 0;
  int unsigned flits_seen = 0;
  int unsigned dones_seen = 0;
  int unsigned bypass_checked = 0;
  int unsigned bad_sent = 0;
  int unsigned bad_seen = 0;
  int unsigned fwd_flits = 0;
  int unsigned fwd_events = 0;
  int unsigned max_depth = 0;
  int snp_credits_held = 0;  // credits the DUT holds, as the mesh sees them
  int snp_buffer = 0;  // flits the mesh still has to drain
  int rsp_credits = 0;  // response credits we hold

  logic expect_done;
  logic [TRK_W-1:0] expect_done_trk;
  logic [2:0] expect_done_flags;
  logic expect_err;
  logic expect_bypass;
  logic [REQ_W-1:0] expect_err_src;
  logic expect_stash_bypass;
  logic expect_stash_rsp = 1'b0;
  logic [TRK_W-1:0] expect_stash_trk;
  logic expect_stash_pull;
  logic [`GHA_TXN_W-1:0] expect_stash_txn;
  logic expect_ack;
  logic expect_resp = 1'b0;
  logic expect_resp_last = 1'b0;
  logic resp_valid;
  logic [N_TRK-1:0] resp_one_left;
  int resp_last_seen;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // one job for a free tracker
  function automatic logic is_fwd(input logic [`GHA_SNP_OP_W-1:0] opcode);
    return opcode == `GHA_SNP_FWD_SHARED || opcode == `GHA_SNP_FWD_UNIQUE;
  endfunction

  task automatic make_job(output logic ok);
    int trk;
    int tries;
    logic [N_REQ-1:0] mask;
    flit_t f;
    ok = 1'b0;
    for (tries = 0; tries < 8; tries++) begin
      trk = $urandom_range(N_TRK - 1);
      if (flits_left[trk] == 0 && answers_left[trk] == 0 && count_left[trk] == 0 && st_state[trk] == ST_NONE) begin
        ok = 1'b1;
        break;
      end
    end
    if (!ok) return;
    sj_trk = trk[TRK_W-1:0];
    sj_line = {$urandom, $urandom};
    sj_req = $urandom_range(N_REQ - 1);
    sj_req_txn = $urandom;
    sj_fwd_valid = $urandom_range(1);
    sj_fwd_opcode = $urandom_range(4);
    sj_fwd_tgt = $urandom_range(N_REQ - 1);
    if (!online[sj_fwd_tgt]) sj_fwd_valid = 1'b0;
    mask = $urandom & online;
    // short jobs in some phases, so that the engine often runs dry and new jobs bypass it
    if ((cycle / 2500) % 4 == 3) mask = mask & (N_REQ'(1) << $urandom_range(N_REQ - 1));
    if (sj_fwd_valid) mask[sj_fwd_tgt] = 1'b0;
    if (!sj_fwd_valid && mask == '0) begin
      ok = 1'b0;
      return;
    end
    sj_inv_mask = mask;
    sj_inv_opcode = $urandom_range(4);
    // the decision asks for acks to the requester only with SnpInv
    sj_ack_to_req = (sj_inv_opcode == `GHA_SNP_INV) && $urandom_range(1);
    sj_home_cnt = sj_fwd_valid + (sj_ack_to_req ? 0 : $countones(mask));

    if (sj_fwd_valid) begin
      f.opcode = sj_fwd_opcode;
      f.tgt = sj_fwd_tgt;
      f.trk = sj_trk;
      f.line = sj_line;
      // only the forwards name the requester
      f.req = is_fwd(sj_fwd_opcode) ? sj_req : '0;
      f.txn = is_fwd(sj_fwd_opcode) ? sj_req_txn : '0;
      f.ack_to_req = 1'b0;
      flits_expected.push_back(f);
      flits_left[trk]++;
    end
    for (int r = 0; r < N_REQ; r++) begin
      if (mask[r]) begin
        f.opcode = sj_inv_opcode;
        f.tgt = r[REQ_W-1:0];
        f.trk = sj_trk;
        f.line = sj_line;
        f.req = sj_ack_to_req ? sj_req : '0;
        f.txn = sj_ack_to_req ? sj_req_txn : '0;
        f.ack_to_req = sj_ack_to_req;
        flits_expected.push_back(f);
        flits_left[trk]++;
      end
    end
    count_left[trk] = sj_home_cnt;
    answers_left[trk] = sj_home_cnt;
    flags_model[trk] = 3'b000;
    jobs_sent++;
  endtask

  // A stash snoop for tracker trk. With a job, after_job stashes may name a job target and the
  // others name a requester that the job leaves alone.
  task automatic make_stash(input int trk, input logic with_job, input logic after_job);
    logic [N_REQ-1:0] job_tgts;
    logic [REQ_W-1:0] tgt;
    int tries;
    logic found;
    job_tgts = '0;
    if (with_job) begin
      job_tgts = sj_inv_mask;
      if (sj_fwd_valid) job_tgts[sj_fwd_tgt] = 1'b1;
    end
    found = 1'b0;
    for (tries = 0; tries < 8 && !found; tries++) begin
      tgt = $urandom_range(N_REQ - 1);
      if (online[tgt] && (after_job ? (job_tgts[tgt] || $urandom_range(3) == 0) : !job_tgts[tgt])) found = 1'b1;
    end
    if (!found) return;
    ss_valid = 1'b1;
    ss_trk = trk[TRK_W-1:0];
    ss_line = with_job ? sj_line : {$urandom, $urandom};
    ss_tgt = tgt;
    ss_opcode = $urandom_range(1) ? `GHA_SNP_STASH_UNIQUE : `GHA_SNP_STASH_SHARED;
    ss_after_job = after_job;
    st_state[trk] = ST_GIVEN;
    st_tgt[trk] = tgt;
    st_op[trk] = ss_opcode;
    st_line[trk] = ss_line;
    st_after_job[trk] = after_job;
    stash_unsent++;
    stash_given++;
    if (after_job) stash_after_job_given++;
    if (!with_job) stash_alone_given++;
  endtask

  function automatic logic tracker_free(input int trk);
    return flits_left[trk] == 0 && answers_left[trk] == 0 && count_left[trk] == 0 && st_state[trk] == ST_NONE;
  endfunction

  // stimulus, applied after each rising edge
  initial begin
    logic ok;
    logic [N_REQ-1:0] online_mask;
    sj_valid = 1'b0;
    ss_valid = 1'b0;
    m_snp_crd_rtn = 1'b0;
    s_rsp_valid = 1'b0;
    s_rsp_txn_id = '0;
    sweep_done = 1'b0;
    online_mask = '1;
    online_mask[$urandom_range(N_REQ - 1)] = $urandom_range(1);
    online = online_mask;
    for (int t = 0; t < N_TRK; t++) begin
      flits_left[t] = 0;
      answers_left[t] = 0;
      count_left[t] = 0;
      st_state[t] = ST_NONE;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    sweep_done <= 1'b1;

    while (cycle < CYCLES || ((flits_expected.size() != 0 || resp_pending.size() != 0 || stash_unsent != 0) &&
                              cycle < CYCLES + 5000)) begin
      int credits_now;
      int credit_rate;
      logic quiet;
      @(posedge clk);
      #1;
      sj_valid = 1'b0;
      ss_valid = 1'b0;
      m_snp_crd_rtn = 1'b0;
      s_rsp_valid = 1'b0;
      expect_bypass = 1'b0;
      expect_stash_bypass = 1'b0;
      expect_ack = 1'b0;
      expect_resp = 1'b0;
      expect_resp_last = 1'b0;
      // the flit on the port now has taken its credit already
      credits_now = snp_credits_held - (m_snp_valid ? 1 : 0);

      // new job, sometimes in bursts to fill the queue, and now and then a stash snoop with it
      // a quiet spell lets the queue drain before the phase of short jobs
      quiet = (cycle / 2500) % 4 == 3 && (cycle % 2500) < (N_REQ > 4 ? 2200 : 1200);
      if (sweep_done && cycle < CYCLES && !quiet &&
          ($urandom_range(99) < ((cycle / 2000) % 2 ? 240 / N_REQ : 60 / N_REQ))) begin
        make_job(ok);
        if (ok) begin
          sj_valid = 1'b1;
          if ($urandom_range(5) == 0) begin
            make_stash(sj_trk, 1'b1, !sj_ack_to_req && $urandom_range(1));
          end else if ($urandom_range(3) == 0) begin
            // the job stands for the victim recall of T's new entry, on another tracker and line
            int trk;
            trk = $urandom_range(N_TRK - 1);
            if (tracker_free(trk)) begin
              make_stash(trk, 1'b0, 1'b0);
              if (ss_valid) begin
                if (ss_line == sj_line) ss_line[0] = ~ss_line[0];
                st_line[trk] = ss_line;
                stash_alone_given--;
                stash_beside_recall++;
                if (credits_now == 0 && flits_expected.size() > $countones(sj_inv_mask) + sj_fwd_valid)
                  stash_kept_beside_queued++;
              end
            end
          end
          // nothing queued and a credit in hand: the flit must leave in the next cycle, unless a
          // stash snoop of the same decision goes first
          expect_bypass = (flits_expected.size() == $countones(
              sj_inv_mask
          ) + sj_fwd_valid) && (credits_now > 0) && !(ss_valid && !ss_after_job);
        end
      end
      // a stash snoop alone, as for a StashOnceShared or a write that snoops nobody
      if (sweep_done && cycle < CYCLES && !sj_valid && $urandom_range(99) < 4) begin
        int trk;
        trk = $urandom_range(N_TRK - 1);
        if (tracker_free(trk)) make_stash(trk, 1'b0, 1'b0);
      end
      if (ss_valid && !ss_after_job) begin
        if (credits_now > 0) expect_stash_bypass = 1'b1;
        else stash_stored++;
      end

      // mesh returns snoop credits while it has room, fewer or none in some phases
      case ((cycle / 1000) % 4)
        1: credit_rate = 10;
        3: credit_rate = (cycle % 1000) < 300 ? 0 : 70;
        default: credit_rate = 70;
      endcase
      if (snp_credits_held + snp_buffer < 15 && $urandom_range(99) < credit_rate) begin
        m_snp_crd_rtn = 1'b1;
        snp_credits_held++;
      end
      if (snp_buffer > 0 && $urandom_range(1)) snp_buffer--;

      // one response a cycle: a due SnpResp, a CompAck or a stray SnpResp
      if (rsp_credits > 0) begin
        int pick;
        logic deliver;
        pick = -1;
        deliver = $urandom_range(3) != 0;
        foreach (resp_pending[i]) begin
          if (resp_pending[i].due <= cycle) begin
            pick = i;
            break;
          end
        end
        if (pick >= 0 && deliver && resp_pending[pick].kind != ANS_JOB) begin
          resp_t r;
          r = resp_pending[pick];
          resp_pending.delete(pick);
          s_rsp_valid = 1'b1;
          s_rsp_opcode = (r.kind == ANS_PULL) ? `GHA_RSP_SNP_RESP_PULL : `GHA_RSP_SNP_RESP;
          s_rsp_src = r.src;
          s_rsp_htid = r.trk;
          s_rsp_state = 0;
          s_rsp_with_data = (r.kind == ANS_STASH_DATA);
          s_rsp_pass_dirty = 1'b0;
          s_rsp_from_buf = 1'b0;
          s_rsp_txn_id = r.txn;
          if (r.kind == ANS_STASH_DATA) begin
            // dropped as unexpected, and T answers again later
            resp_t again;
            expect_err = 1'b1;
            expect_err_src = r.src;
            stash_data_errors++;
            again = r;
            again.kind = $urandom_range(1) ? ANS_PULL : ANS_DECLINE;
            again.txn = $urandom;
            again.due = cycle + 1 + $urandom_range(20);
            resp_pending.push_back(again);
          end else begin
            expect_stash_rsp = 1'b1;
            expect_stash_trk = r.trk;
            expect_stash_pull = (r.kind == ANS_PULL);
            expect_stash_txn = r.txn;
            st_state[r.trk] = ST_NONE;
            if (r.kind == ANS_PULL) pulls_sent++;
            else declines_sent++;
          end
        end else if (pick >= 0 && deliver) begin
          resp_t r;
          r = resp_pending[pick];
          resp_pending.delete(pick);
          s_rsp_valid = 1'b1;
          s_rsp_opcode = `GHA_RSP_SNP_RESP;
          s_rsp_src = r.src;
          s_rsp_htid = r.trk;
          s_rsp_state = $urandom_range(3);
          s_rsp_with_data = r.with_data;
          s_rsp_pass_dirty = r.pass_dirty;
          s_rsp_from_buf = r.from_buf;
          s_rsp_txn_id = $urandom;
          expect_resp = 1'b1;
          expect_resp_last = (count_left[r.trk] == 1);
          answers_left[r.trk]--;
          count_left[r.trk]--;
          flags_model[r.trk] |= {r.with_data, r.pass_dirty, r.from_buf};
          if (count_left[r.trk] == 0) begin
            expect_done = 1'b1;
            expect_done_trk = r.trk;
            expect_done_flags = flags_model[r.trk];
          end
        end else if (cycle < CYCLES && $urandom_range(9) == 0) begin
          int trk;
          int kind;
          trk = $urandom_range(N_TRK - 1);
          s_rsp_valid = 1'b1;
          s_rsp_htid = trk;
          s_rsp_src = $urandom_range(N_REQ - 1);
          // never T of a stash that awaits its answer, which would be an answer and not a stray
          if (st_state[trk] == ST_AWAITED && s_rsp_src[REQ_W-1:0] == st_tgt[trk])
            s_rsp_src = (st_tgt[trk] + 1) % N_REQ;
          s_rsp_state = 0;
          s_rsp_with_data = 1'b0;
          s_rsp_pass_dirty = 1'b0;
          s_rsp_from_buf = 1'b0;
          s_rsp_txn_id = $urandom;
          kind = $urandom_range(3);
          if (kind < 2) begin
            s_rsp_opcode = `GHA_RSP_COMP_ACK;
            expect_ack = 1'b1;
          end else if (kind == 2) begin
            s_rsp_opcode = `GHA_RSP_SNP_RESP_PULL;
            expect_err = 1'b1;
            expect_err_src = s_rsp_src[REQ_W-1:0];
            stray_pulls++;
            bad_sent++;
          end else if (count_left[trk] == 0) begin
            s_rsp_opcode = `GHA_RSP_SNP_RESP;
            expect_resp = 1'b1;
            expect_err = 1'b1;
            expect_err_src = s_rsp_src[REQ_W-1:0];
            bad_sent++;
          end else begin
            s_rsp_valid = 1'b0;
          end
        end
        if (s_rsp_valid) rsp_credits--;
      end
    end

    @(posedge clk);
    #1;
    sj_valid = 1'b0;
    ss_valid = 1'b0;
    m_snp_crd_rtn = 1'b0;
    s_rsp_valid = 1'b0;
    expect_resp = 1'b0;
    expect_stash_bypass = 1'b0;
    repeat (4) @(posedge clk);
    if (flits_expected.size() != 0) fail($sformatf("%0d flits never sent", flits_expected.size()));
    if (stash_unsent != 0) fail($sformatf("%0d stash snoops never sent", stash_unsent));
    for (int t = 0; t < N_TRK; t++) begin
      if (st_state[t] != ST_NONE) fail($sformatf("stash of tracker %0d never answered", t));
    end
    if (stash_events != stash_flits) fail($sformatf("%0d STASH_SNP events for %0d stash snoops", stash_events, stash_flits));
    if (decline_events != declines_sent) fail($sformatf("%0d STASH_DECLINE events for %0d declines", decline_events, declines_sent));
    if (pull_events != pulls_sent + stray_pulls)
      fail($sformatf("%0d STASH_PULL events for %0d pulls and %0d stray ones", pull_events, pulls_sent, stray_pulls));
    if (stash_reports != pulls_sent + declines_sent)
      fail($sformatf("%0d stash answers reported for %0d sent", stash_reports, pulls_sent + declines_sent));
    if (queue_depth != 0) fail($sformatf("queue_depth %0d after the drain", queue_depth));
    if (fwd_events != fwd_flits) fail($sformatf("%0d forward events for %0d forwards", fwd_events, fwd_flits));
    if (resp_pending.size() != 0) fail($sformatf("%0d answers never delivered", resp_pending.size()));
    $display("tb_snp: %0d jobs, %0d flits, %0d done, %0d bypass checks, %0d stray answers logged, depth %0d",
             jobs_sent, flits_seen, dones_seen, bypass_checked, bad_seen, max_depth);
    $display("tb_snp: %0d last SnpResps flagged in their port cycle", resp_last_seen);
    $display("tb_snp: %0d stash snoops given (%0d after their job, %0d alone, %0d without a credit), %0d sent, %0d bypass checks",
             stash_given, stash_after_job_given, stash_alone_given, stash_stored, stash_flits, stash_bypass_checked);
    $display("tb_snp: %0d stash snoops beside another tracker's job, %0d of them kept without a credit while that job was queued",
             stash_beside_recall, stash_kept_beside_queued);
    $display("tb_snp: %0d pulls, %0d declines, %0d stash answers with data and %0d stray pulls logged",
             pulls_sent, declines_sent, stash_data_errors, stray_pulls);
    if (resp_last_seen != dones_seen) fail($sformatf("%0d last SnpResps for %0d rounds done", resp_last_seen, dones_seen));
    if (errors == 0 && jobs_sent > 100 && dones_seen > 50 && bypass_checked > 10 && bad_seen > 5 &&
        stash_flits > 50 && stash_after_job_given > 10 && stash_alone_given > 10 && stash_stored > 3 &&
        stash_beside_recall > 10 && stash_kept_beside_queued > 3 &&
        stash_bypass_checked > 10 && pulls_sent > 10 && declines_sent > 10 && stash_data_errors > 2 && stray_pulls > 5)
      $display("tb_snp: 1 passed, 0 failed");
    else begin
      $error("tb_snp: 0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

  // checks, sampled just before each rising edge
  logic bypass_pending = 1'b0;
  logic [TRK_W-1:0] bypass_trk;
  logic done_pending = 1'b0;
  logic resp_event_expected = 1'b0;
  logic [TRK_W-1:0] done_trk_expected;
  logic [2:0] done_flags_expected;
  logic err_pending = 1'b0;
  logic [REQ_W-1:0] err_src_pending;
  logic stash_bypass_pending = 1'b0;
  logic [TRK_W-1:0] stash_bypass_trk;
  logic stash_rsp_pending = 1'b0;
  logic [TRK_W-1:0] stash_trk_pending;
  logic stash_pull_pending;
  logic [`GHA_TXN_W-1:0] stash_txn_pending;
  logic pull_event_expected = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // event pulses: a sent flit in its own cycle, a SnpResp one cycle after the port
      if (evt_snp_sent !== m_snp_valid) fail("evt_snp_sent does not follow m_snp_valid");
      if (evt_snp_resp !== resp_event_expected) fail("evt_snp_resp does not follow the SnpResp flits");
      resp_event_expected <= s_rsp_valid && s_rsp_opcode == `GHA_RSP_SNP_RESP;
      if (evt_stash_pull !== pull_event_expected) fail("evt_stash_pull does not follow the SnpRespPull flits");
      pull_event_expected <= s_rsp_valid && s_rsp_opcode == `GHA_RSP_SNP_RESP_PULL;
      if (evt_stash_pull) pull_events++;
      if (evt_stash_decline) decline_events++;
      if (evt_stash_snp) stash_events++;
      if (evt_stash_snp !== (m_snp_valid && (m_snp_opcode == `GHA_SNP_STASH_UNIQUE || m_snp_opcode == `GHA_SNP_STASH_SHARED)))
        fail("evt_stash_snp does not follow the stash flits");
      if (evt_fwd) fwd_events++;
      if (queue_depth > max_depth) max_depth = queue_depth;
      if (queue_depth > flits_expected.size() + stash_unsent + 1)
        fail($sformatf("queue_depth %0d with %0d flits and %0d stash snoops unsent", queue_depth,
                       flits_expected.size(), stash_unsent));

      // T's answer reported one cycle after the port, never counted as a job answer
      if (stash_rsp_pending) begin
        if (!stash_rsp_valid || stash_rsp_trk != stash_trk_pending || stash_rsp_pull !== stash_pull_pending ||
            (stash_pull_pending && stash_rsp_txn != stash_txn_pending))
          fail($sformatf("stash answer of tracker %0d: valid %0d trk %0d pull %0d txn %0h, expected pull %0d txn %0h",
                         stash_trk_pending, stash_rsp_valid, stash_rsp_trk, stash_rsp_pull, stash_rsp_txn,
                         stash_pull_pending, stash_txn_pending));
        if (evt_stash_decline !== !stash_pull_pending) fail("evt_stash_decline does not follow the decline");
        stash_reports++;
      end else begin
        if (stash_rsp_valid) fail($sformatf("unexpected stash answer for tracker %0d", stash_rsp_trk));
        if (evt_stash_decline) fail("evt_stash_decline without a decline");
      end
      stash_rsp_pending <= expect_stash_rsp;
      stash_trk_pending <= expect_stash_trk;
      stash_pull_pending <= expect_stash_pull;
      stash_txn_pending <= expect_stash_txn;
      expect_stash_rsp = 1'b0;

      // CompAck in the port cycle
      if (expect_ack) begin
        if (!ack_valid || ack_trk != s_rsp_htid[TRK_W-1:0]) fail("CompAck not passed on");
      end else if (ack_valid) begin
        fail("ack_valid without CompAck");
      end

      // SnpResp in the port cycle, flagged when it is its tracker's last
      if (resp_valid !== expect_resp) fail("resp_valid does not follow the SnpResp flits");
      if (expect_resp && (ack_trk != s_rsp_htid[TRK_W-1:0] ||
                          resp_one_left[s_rsp_htid[TRK_W-1:0]] !== expect_resp_last))
        fail($sformatf("SnpResp to %0d: last %0d, expected %0d", s_rsp_htid, resp_one_left[s_rsp_htid[TRK_W-1:0]],
                       expect_resp_last));
      if (expect_resp && expect_resp_last) resp_last_seen++;

      // flit order and fields; a stash snoop is checked against its tracker's stash
      if (m_snp_valid && (m_snp_opcode == `GHA_SNP_STASH_UNIQUE || m_snp_opcode == `GHA_SNP_STASH_SHARED)) begin
        int trk;
        trk = m_snp_htid;
        stash_flits++;
        if (trk >= N_TRK || st_state[trk] != ST_GIVEN) begin
          fail($sformatf("stash snoop to tracker %0d that has none waiting", m_snp_htid));
        end else begin
          if (m_snp_opcode != st_op[trk] || m_snp_tgt != st_tgt[trk] || m_snp_addr != {st_line[trk], 6'b0} ||
              m_snp_fwd_id != 0 || m_snp_fwd_txn_id != 0 || m_snp_ack_to_req !== 1'b0)
            fail($sformatf("stash snoop of tracker %0d: op %0d tgt %0d line %0h, expected op %0d tgt %0d line %0h", trk,
                           m_snp_opcode, m_snp_tgt, m_snp_addr[`GHA_ADDR_W-1:6], st_op[trk], st_tgt[trk], st_line[trk]));
          if (st_after_job[trk] && (answers_left[trk] != 0 || flits_left[trk] != 0))
            fail($sformatf("stash snoop of tracker %0d before its job's last answer (%0d flits, %0d answers left)",
                           trk, flits_left[trk], answers_left[trk]));
          begin
            resp_t r;
            int kind;
            r.trk = trk[TRK_W-1:0];
            r.src = st_tgt[trk];
            r.with_data = 1'b0;
            r.pass_dirty = 1'b0;
            r.from_buf = 1'b0;
            kind = $urandom_range(9);
            r.kind = (kind == 0) ? ANS_STASH_DATA : (kind < 5) ? ANS_PULL : ANS_DECLINE;
            r.txn = $urandom;
            r.due = cycle + 2 + $urandom_range(40);
            resp_pending.push_back(r);
          end
          st_state[trk] = ST_AWAITED;
          stash_unsent--;
        end
        snp_credits_held--;
        snp_buffer++;
        if (snp_credits_held < 0) fail("snoop sent without a credit");
      end else if (m_snp_valid) begin
        flit_t f;
        flits_seen++;
        if (flits_expected.size() == 0) begin
          fail("unexpected snoop flit");
        end else begin
          f = flits_expected.pop_front();
          if (m_snp_opcode != f.opcode || m_snp_tgt != f.tgt || m_snp_htid != f.trk ||
              m_snp_addr != {f.line, 6'b0} || m_snp_fwd_id != f.req ||
              m_snp_fwd_txn_id != f.txn || m_snp_ack_to_req != f.ack_to_req)
            fail($sformatf("flit op %0d tgt %0d trk %0d, expected op %0d tgt %0d trk %0d",
                           m_snp_opcode, m_snp_tgt, m_snp_htid, f.opcode, f.tgt, f.trk));
          flits_left[f.trk]--;
          if (f.opcode == `GHA_SNP_FWD_SHARED || f.opcode == `GHA_SNP_FWD_UNIQUE) fwd_flits++;
          // home-directed answers come back after a random delay
          if (!f.ack_to_req) begin
            resp_t r;
            r.trk = f.trk;
            r.src = f.tgt;
            r.with_data = $urandom_range(3) == 0;
            r.pass_dirty = $urandom_range(7) == 0;
            r.from_buf = $urandom_range(7) == 0;
            r.kind = ANS_JOB;
            r.txn = '0;
            r.due = cycle + 2 + $urandom_range(30);
            resp_pending.push_back(r);
          end
        end
        snp_credits_held--;
        snp_buffer++;
        if (snp_credits_held < 0) fail("snoop sent without a credit");
      end
      // a stored stash snoop must not take the cycle of a bypassed job
      if (bypass_pending && (!m_snp_valid || evt_stash_snp || m_snp_htid != bypass_trk))
        fail("bypassed job did not reach m_snp in one cycle");
      if (bypass_pending) bypass_checked++;
      bypass_pending <= sj_valid && expect_bypass;
      bypass_trk <= sj_trk;
      if (stash_bypass_pending) begin
        if (!evt_stash_snp || m_snp_htid != stash_bypass_trk)
          fail($sformatf("stash snoop of tracker %0d did not reach m_snp in one cycle", stash_bypass_trk));
        stash_bypass_checked++;
      end
      stash_bypass_pending <= expect_stash_bypass;
      stash_bypass_trk <= ss_trk;

      // snp_done one cycle after the last answer
      if (done_pending) begin
        if (!snp_done_valid || snp_done_trk != done_trk_expected ||
            {snp_done_with_data, snp_done_pass_dirty, snp_done_from_buf} != done_flags_expected)
          fail($sformatf("snp_done %0d trk %0d, expected trk %0d", snp_done_valid, snp_done_trk,
                         done_trk_expected));
        dones_seen++;
      end else if (snp_done_valid) begin
        fail("unexpected snp_done");
      end
      done_pending <= expect_done;
      done_trk_expected <= expect_done_trk;
      done_flags_expected <= expect_done_flags;
      expect_done = 1'b0;

      // stray answers logged
      if (err_pending) begin
        if (!err_valid || err_class != `GHA_ERRC_UNEXPECTED_RSP || err_src != err_src_pending)
          fail("stray answer not logged with its source");
        bad_seen++;
      end else if (err_valid) begin
        fail("unexpected error log");
      end
      err_pending <= expect_err;
      err_src_pending <= expect_err_src;
      expect_err = 1'b0;

      // response credits
      if (s_rsp_crd_rtn) rsp_credits++;
      if (rsp_credits > `GHA_RSP_IN_CREDITS) fail("more than 8 response credits");
    end
  end

endmodule

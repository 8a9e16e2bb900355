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
      .err_valid(err_valid),
      .err_class(err_class),
      .err_src(err_src),
      .err_line(err_line),
      .evt_snp_sent(evt_snp_sent),
      .evt_snp_resp(evt_snp_resp),
      .evt_fwd(evt_fwd),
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

  typedef struct packed {
    logic [TRK_W-1:0] trk;
    logic [REQ_W-1:0] src;
    logic with_data;
    logic pass_dirty;
    logic from_buf;
    int unsigned due;
  } resp_t;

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
  task automatic make_job(output logic ok);
    int trk;
    int tries;
    logic [N_REQ-1:0] mask;
    flit_t f;
    ok = 1'b0;
    for (tries = 0; tries < 8; tries++) begin
      trk = $urandom_range(N_TRK - 1);
      if (flits_left[trk] == 0 && answers_left[trk] == 0 && count_left[trk] == 0) begin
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
    if (sj_fwd_valid) mask[sj_fwd_tgt] = 1'b0;
    if (!sj_fwd_valid && mask == '0) begin
      ok = 1'b0;
      return;
    end
    sj_inv_mask = mask;
    sj_inv_opcode = $urandom_range(4);
    sj_ack_to_req = $urandom_range(1);
    sj_home_cnt = sj_fwd_valid + (sj_ack_to_req ? 0 : $countones(mask));

    if (sj_fwd_valid) begin
      f.opcode = sj_fwd_opcode;
      f.tgt = sj_fwd_tgt;
      f.trk = sj_trk;
      f.line = sj_line;
      f.req = sj_req;
      f.txn = sj_req_txn;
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
        f.req = sj_req;
        f.txn = sj_req_txn;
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

  // stimulus, applied after each rising edge
  initial begin
    logic ok;
    logic [N_REQ-1:0] online_mask;
    sj_valid = 1'b0;
    m_snp_crd_rtn = 1'b0;
    s_rsp_valid = 1'b0;
    sweep_done = 1'b0;
    online_mask = '1;
    online_mask[$urandom_range(N_REQ - 1)] = $urandom_range(1);
    online = online_mask;
    for (int t = 0; t < N_TRK; t++) begin
      flits_left[t] = 0;
      answers_left[t] = 0;
      count_left[t] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    sweep_done <= 1'b1;

    while (cycle < CYCLES || ((flits_expected.size() != 0 || resp_pending.size() != 0) &&
                              cycle < CYCLES + 5000)) begin
      @(posedge clk);
      #1;
      sj_valid = 1'b0;
      m_snp_crd_rtn = 1'b0;
      s_rsp_valid = 1'b0;
      expect_bypass = 1'b0;
      expect_ack = 1'b0;
      expect_resp = 1'b0;
      expect_resp_last = 1'b0;

      // new job, sometimes in bursts to fill the queue
      if (sweep_done && cycle < CYCLES && ($urandom_range(99) < ((cycle / 2000) % 2 ? 240 / N_REQ : 60 / N_REQ))) begin
        make_job(ok);
        if (ok) begin
          // nothing queued and a credit in hand: the flit must leave in the next cycle
          expect_bypass = (flits_expected.size() == $countones(
              sj_inv_mask
          ) + sj_fwd_valid) && (snp_credits_held > 0);
          sj_valid = 1'b1;
        end
      end

      // mesh returns snoop credits while it has room, fewer in some phases
      if (snp_credits_held + snp_buffer < 15 && $urandom_range(99) < ((cycle / 1000) % 3 == 1 ? 10 : 70)) begin
        m_snp_crd_rtn = 1'b1;
        snp_credits_held++;
      end
      if (snp_buffer > 0 && $urandom_range(1)) snp_buffer--;

      // one response a cycle: a due SnpResp, a CompAck or a stray SnpResp
      if (rsp_credits > 0) begin
        int pick;
        pick = -1;
        foreach (resp_pending[i]) begin
          if (resp_pending[i].due <= cycle) begin
            pick = i;
            break;
          end
        end
        if (pick >= 0 && $urandom_range(3) != 0) begin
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
          trk = $urandom_range(N_TRK - 1);
          s_rsp_valid = 1'b1;
          s_rsp_htid = trk;
          s_rsp_src = $urandom_range(N_REQ - 1);
          s_rsp_state = 0;
          s_rsp_with_data = 1'b0;
          s_rsp_pass_dirty = 1'b0;
          s_rsp_from_buf = 1'b0;
          if ($urandom_range(1)) begin
            s_rsp_opcode = `GHA_RSP_COMP_ACK;
            expect_ack = 1'b1;
          end else if (count_left[trk] == 0) begin
            s_rsp_opcode = `GHA_RSP_SNP_RESP;
            expect_resp = 1'b1;
            expect_err = 1'b1;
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
    m_snp_crd_rtn = 1'b0;
    s_rsp_valid = 1'b0;
    expect_resp = 1'b0;
    repeat (4) @(posedge clk);
    if (flits_expected.size() != 0) fail($sformatf("%0d flits never sent", flits_expected.size()));
    if (queue_depth != 0) fail($sformatf("queue_depth %0d after the drain", queue_depth));
    if (fwd_events != fwd_flits) fail($sformatf("%0d forward events for %0d forwards", fwd_events, fwd_flits));
    if (resp_pending.size() != 0) fail($sformatf("%0d answers never delivered", resp_pending.size()));
    $display("tb_snp: %0d jobs, %0d flits, %0d done, %0d bypass checks, %0d stray answers logged, depth %0d",
             jobs_sent, flits_seen, dones_seen, bypass_checked, bad_seen, max_depth);
    $display("tb_snp: %0d last SnpResps flagged in their port cycle", resp_last_seen);
    if (resp_last_seen != dones_seen) fail($sformatf("%0d last SnpResps for %0d rounds done", resp_last_seen, dones_seen));
    if (errors == 0 && jobs_sent > 100 && dones_seen > 50 && bypass_checked > 10 && bad_seen > 5)
      $display("tb_snp: 1 passed, 0 failed");
    else begin
      $error("tb_snp: 0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

  // checks, sampled just before each rising edge
  logic bypass_pending = 1'b0;
  logic done_pending = 1'b0;
  logic resp_event_expected = 1'b0;
  logic [TRK_W-1:0] done_trk_expected;
  logic [2:0] done_flags_expected;
  logic err_pending = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // event pulses: a sent flit in its own cycle, a SnpResp one cycle after the port
      if (evt_snp_sent !== m_snp_valid) fail("evt_snp_sent does not follow m_snp_valid");
      if (evt_snp_resp !== resp_event_expected) fail("evt_snp_resp does not follow the SnpResp flits");
      resp_event_expected <= s_rsp_valid && s_rsp_opcode == `GHA_RSP_SNP_RESP;
      if (evt_fwd) fwd_events++;
      if (queue_depth > max_depth) max_depth = queue_depth;
      if (queue_depth > flits_expected.size() + 1)
        fail($sformatf("queue_depth %0d with %0d flits unsent", queue_depth, flits_expected.size()));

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

      // flit order and fields
      if (m_snp_valid) begin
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
            r.due = cycle + 2 + $urandom_range(30);
            resp_pending.push_back(r);
          end
        end
        snp_credits_held--;
        snp_buffer++;
        if (snp_credits_held < 0) fail("snoop sent without a credit");
      end
      if (bypass_pending && !m_snp_valid) fail("bypassed job did not reach m_snp in one cycle");
      if (bypass_pending) bypass_checked++;
      bypass_pending <= sj_valid && expect_bypass;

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
        if (!err_valid || err_class != `GHA_ERRC_UNEXPECTED_RSP) fail("stray SnpResp not logged");
        bad_seen++;
      end else if (err_valid) begin
        fail("unexpected error log");
      end
      err_pending <= expect_err;
      expect_err = 1'b0;

      // response credits
      if (s_rsp_crd_rtn) rsp_credits++;
      if (rsp_credits > `GHA_RSP_IN_CREDITS) fail("more than 8 response credits");
    end
  end

endmodule

// Formal harness for gha_ingress
`default_nettype none
`include "gha_defs.vh"

module gha_ingress_formal #(
    parameter N_REQ = 2,
    parameter SF_SETS = 16,
    parameter GROUP = 0,
    parameter LINE_BITS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire s_req_valid,
    input wire [`GHA_REQ_OP_W-1:0] s_req_opcode,
    input wire [`GHA_NODE_W-1:0] s_req_src,
    input wire [`GHA_TXN_W-1:0] s_req_txn_id,
    input wire [`GHA_QOS_W-1:0] s_req_qos,
    input wire [`GHA_ADDR_W-1:0] s_req_addr,
    input wire [`GHA_ATOP_W-1:0] s_req_atomic_op,
    input wire [`GHA_ATSIZE_W-1:0] s_req_size,
    input wire sweep_done,
    input wire [N_REQ-1:0] online,
    input wire [N_REQ-1:0] credit_grant,
    input wire throttle_en,
    input wire [$clog2(N_REQ)-1:0] throttle_req,
    input wire [2:0] throttle_limit,
    input wire [7:0] age_limit,
    input wire [`GHA_SF_BANKS-1:0] issue_bank_ok,
    input wire [`GHA_SF_BANKS-1:0] pipe_set_valid,
    input wire [`GHA_SF_BANKS*$clog2(SF_SETS)-1:0] pipe_set,
    input wire [N_REQ-1:0] trk_can_alloc,
    input wire new_grant
);

  localparam REQ_W = $clog2(N_REQ);
  localparam SET_W = $clog2(SF_SETS);
  localparam DEPTH = `GHA_REQ_CREDITS;
  localparam SLOT_W = $clog2(DEPTH);
  localparam N_ENTRY = N_REQ * DEPTH;
  localparam ENTRY_W = $clog2(N_ENTRY);

  localparam CNT_W = 4;

  // Each group of checks is a task of its own, which keeps every proof small.
  localparam ORDER = 0;
  localparam CREDIT = 1;
  localparam OFFER = 2;
  localparam THROTTLE = 3;

  wire [N_REQ-1:0] s_req_crd_rtn;
  wire new_valid;
  wire [`GHA_REQ_OP_W-1:0] new_opcode;
  wire [REQ_W-1:0] new_src;
  wire [`GHA_TXN_W-1:0] new_txn_id;
  wire [`GHA_QOS_W-1:0] new_qos;
  wire [`GHA_LINE_W-1:0] new_line;
  wire [SET_W-1:0] new_set;
  wire err_valid;
  wire [`GHA_ERRC_W-1:0] err_class;
  wire [REQ_W-1:0] err_src;
  wire [`GHA_LINE_W-1:0] err_line;
  wire evt_req_accept;

  gha_ingress #(
      .N_REQ  (N_REQ),
      .SF_SETS(SF_SETS)
  ) dut (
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
      .s_req_stash_valid(1'b0),
      .s_req_stash_tgt('0),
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
      .new_grant(new_grant),
      .err_valid(err_valid),
      .err_class(err_class),
      .err_src(err_src),
      .err_line(err_line),
      .evt_req_accept(evt_req_accept)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // environment
  always @(*) begin
    if (!started) assume (!rst_n);
    assume (s_req_addr[`GHA_ADDR_W-1:`GHA_OFFSET_W+LINE_BITS] == 0);
    assume (!new_grant || new_valid);

    // Narrow fields keep the proof small. The opcodes left in are ReadShared, ReadUnique, CleanInvalid
    // and DomainExit, and the age limit stays below 8.
    assume (s_req_txn_id[`GHA_TXN_W-1:1] == 0);
    assume (s_req_opcode[2:1] == 2'b00);
    assume (age_limit[7:3] == 0);
  end

  // Model of the request buffers, written from the port: one queue a requester, our own arrival
  // order between entries, and the credits each requester holds.
  reg [N_ENTRY-1:0] model_valid;
  reg [LINE_BITS-1:0] model_line[0:N_ENTRY-1];
  reg [`GHA_REQ_OP_W-1:0] model_opcode[0:N_ENTRY-1];
  reg [`GHA_TXN_W-1:0] model_txn_id[0:N_ENTRY-1];
  reg [`GHA_QOS_W-1:0] model_qos[0:N_ENTRY-1];
  reg [N_ENTRY-1:0] model_released;
  reg [N_ENTRY-1:0] model_fresh;
  reg [N_ENTRY*N_ENTRY-1:0] model_before;
  reg [SLOT_W-1:0] model_head[0:N_REQ-1];
  reg [SLOT_W-1:0] model_tail[0:N_REQ-1];
  reg [CNT_W-1:0] model_buffered[0:N_REQ-1];
  reg [CNT_W-1:0] model_held[0:N_REQ-1];
  reg model_accept_last;
  reg [N_REQ-1:0] model_left;
  reg [N_REQ-1:0] model_member;

  wire src_in_range = (s_req_src < N_REQ);
  wire [REQ_W-1:0] src = s_req_src[REQ_W-1:0];
  wire [CNT_W-1:0] available = model_held[src] + s_req_crd_rtn[src];
  wire accept = s_req_valid && src_in_range && online[src] && !credit_grant[src] && !model_left[src] &&
      (available != 0);
  wire [ENTRY_W-1:0] accept_entry = {src, model_tail[src]};
  wire [LINE_BITS-1:0] accept_line = s_req_addr[`GHA_OFFSET_W+:LINE_BITS];

  wire issue = new_valid && new_grant;
  wire [ENTRY_W-1:0] issue_entry = {new_src, model_head[new_src]};

  integer req;
  integer entry;
  integer other;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_valid <= 0;
      model_before <= 0;
      model_accept_last <= 1'b0;
      model_left <= 0;
      model_member <= 0;
      for (req = 0; req < N_REQ; req = req + 1) begin
        model_head[req] <= 0;
        model_tail[req] <= 0;
        model_buffered[req] <= 0;
        model_held[req] <= 0;
      end
      model_released <= 0;
      model_fresh <= 0;
    end else begin
      model_accept_last <= accept;

      // A requester whose DomainExit was taken is refused until it enters again.
      for (req = 0; req < N_REQ; req = req + 1) begin
        if (credit_grant[req]) begin
          model_left[req] <= 1'b0;
          model_member[req] <= 1'b1;
        end else if (accept && src == req && s_req_opcode == `GHA_REQ_DOMAIN_EXIT) begin
          model_left[req] <= 1'b1;
          model_member[req] <= 1'b0;
        end
      end

      // credits and queues
      for (req = 0; req < N_REQ; req = req + 1) begin
        if (credit_grant[req]) begin
          model_held[req] <= 0;
        end else begin
          model_held[req] <= model_held[req] + s_req_crd_rtn[req] - (accept && src == req);
        end
        model_buffered[req] <= model_buffered[req] + (accept && src == req) -
            (issue && new_src == req);
        if (accept && src == req) model_tail[req] <= model_tail[req] + 1'b1;
        if (issue && new_src == req) model_head[req] <= model_head[req] + 1'b1;
      end

      // The buffer frees a same-line successor one cycle after the issue, to keep the grant off that
      // path, so we allow it that cycle. That includes a request arriving in the issue cycle.
      for (entry = 0; entry < N_ENTRY; entry = entry + 1) begin
        model_released[entry] <= issue && (model_line[issue_entry] == (accept && accept_entry == entry ?
            accept_line : model_line[entry])) && ((model_valid[entry] && model_before[issue_entry*N_ENTRY+entry]) ||
            (accept && accept_entry == entry));
      end

      // An arrival spends one cycle in P0, where it is only offered with every other buffer empty.
      for (entry = 0; entry < N_ENTRY; entry = entry + 1) begin
        model_fresh[entry] <= accept && accept_entry == entry;
      end

      if (issue) model_valid[issue_entry] <= 1'b0;

      if (accept) begin
        model_valid[accept_entry] <= 1'b1;
        model_line[accept_entry] <= accept_line;
        model_opcode[accept_entry] <= s_req_opcode;
        model_txn_id[accept_entry] <= s_req_txn_id;
        model_qos[accept_entry] <= s_req_qos;
        for (other = 0; other < N_ENTRY; other = other + 1) begin
          model_before[other*N_ENTRY+accept_entry] <= model_valid[other] &&
              !(issue && issue_entry == other);
          model_before[accept_entry*N_ENTRY+other] <= 1'b0;
        end
      end
    end
  end

  // checks on the issued request
  reg issue_known;
  reg issue_overtakes;
  always @(*) begin
    issue_known = model_valid[issue_entry] && (model_buffered[new_src] != 0) &&
        (new_line == model_line[issue_entry]) && (new_opcode == model_opcode[issue_entry]) &&
        (new_txn_id == model_txn_id[issue_entry]) && (new_qos == model_qos[issue_entry]);
    issue_overtakes = 1'b0;
    for (other = 0; other < N_ENTRY; other = other + 1) begin
      if (model_valid[other] && model_before[other*N_ENTRY+issue_entry] &&
          model_line[other] == model_line[issue_entry]) begin
        issue_overtakes = 1'b1;
      end
    end
  end

  // A head whose older same-line requests have all issued is offered as soon as its bank, set and
  // tracker checks pass. Lines stay below SF_SETS, so a line's set is the line itself.
  reg [N_REQ-1:0] head_open;
  reg [ENTRY_W-1:0] head;
  reg [SET_W-1:0] head_set;
  reg head_set_busy;
  integer stage;
  always @(*) begin
    for (req = 0; req < N_REQ; req = req + 1) begin
      head = {req[REQ_W-1:0], model_head[req]};
      head_set = model_line[head];
      head_set_busy = 1'b0;
      for (stage = 0; stage < `GHA_SF_BANKS; stage = stage + 1) begin
        if (pipe_set_valid[stage] && pipe_set[stage*SET_W+:SET_W] == head_set) begin
          head_set_busy = 1'b1;
        end
      end
      head_open[req] = model_valid[head] && !model_released[head] && !head_set_busy &&
          !(model_fresh[head] && ((model_valid & ~({{(N_ENTRY - 1) {1'b0}}, 1'b1} << head)) != 0)) &&
          issue_bank_ok[head_set[`GHA_SF_BANK_W-1:0]] && trk_can_alloc[req];
      for (other = 0; other < N_ENTRY; other = other + 1) begin
        if (model_valid[other] && model_before[other*N_ENTRY+head] && model_line[other] == model_line[head]) begin
          head_open[req] = 1'b0;
        end
      end
    end
  end

  // credit bound
  reg credits_ok;
  always @(*) begin
    credits_ok = 1'b1;
    for (req = 0; req < N_REQ; req = req + 1) begin
      if (model_held[req] + s_req_crd_rtn[req] + model_buffered[req] > DEPTH) credits_ok = 1'b0;
    end
  end

  // Credit limit of each requester: LIMIT under the throttle, four otherwise. A requester below
  // its limit is owed a credit while it is in the domain and online after the sweep, except in
  // the cycle of its domain entry or of its accepted DomainExit.
  reg [CNT_W-1:0] limit;
  reg [N_REQ-1:0] over_limit;
  reg [N_REQ-1:0] owed;
  reg [N_REQ-1:0] owed_last;
  always @(*) begin
    for (req = 0; req < N_REQ; req = req + 1) begin
      limit = DEPTH;
      if (throttle_en && throttle_req == req && throttle_limit < DEPTH) limit = throttle_limit;
      over_limit[req] = s_req_crd_rtn[req] && (model_held[req] + model_buffered[req] + 1'b1 > limit);
      owed[req] = sweep_done && model_member[req] && online[req] && !credit_grant[req] &&
          !(accept && src == req && s_req_opcode == `GHA_REQ_DOMAIN_EXIT) &&
          (model_held[req] + model_buffered[req] < limit) && !s_req_crd_rtn[req];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) owed_last <= 0;
    else owed_last <= owed;
  end

  // Link between the model and the buffer state. These checks run in every task. They hold the
  // P0 register, the buffers and the dependency matrix to the model, which makes each property
  // inductive, and without them the proofs ran into their time limits.
  wire p0_valid = dut.p0_valid_reg;
  wire [ENTRY_W-1:0] p0_entry = dut.p0_entry_reg;
  wire [REQ_W-1:0] p0_src = p0_entry[ENTRY_W-1:SLOT_W];
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [`GHA_LINE_W-LINE_BITS-1:0] LINE_HIGH = 0;

  reg [31:0] link_fail;
  wire link_ok = link_fail == 0;
  reg [SLOT_W-1:0] slot_offset;
  reg in_p0;
  reg in_window;
  reg same_line;
  always @(*) begin
    link_fail = 0;

    // pointers, counts and credits
    for (req = 0; req < N_REQ; req = req + 1) begin
      if (dut.read_ptr_reg[req*SLOT_W+:SLOT_W] != model_head[req]) link_fail[1] = 1'b1;
      if (dut.write_ptr_reg[req*SLOT_W+:SLOT_W] != model_tail[req]) link_fail[2] = 1'b1;
      if (model_buffered[req] != dut.count_reg[req*COUNT_W+:COUNT_W] + (p0_valid && p0_src == req))
        link_fail[3] = 1'b1;
      if (model_buffered[req] + model_held[req] + dut.credit_return_reg[req] > DEPTH) link_fail[4] = 1'b1;
      if (model_tail[req] - model_head[req] != model_buffered[req][SLOT_W-1:0]) link_fail[20] = 1'b1;
      if (model_held[req] + dut.credit_return_reg[req] != dut.credit_out_reg[req*COUNT_W+:COUNT_W])
        link_fail[5] = 1'b1;
      if (model_left[req] && dut.member_reg[req]) link_fail[6] = 1'b1;
      if (!model_left[req] && !dut.member_reg[req] && dut.credit_out_reg[req*COUNT_W+:COUNT_W] != 0)
        link_fail[7] = 1'b1;
      if (GROUP == THROTTLE && model_member[req] != dut.member_reg[req]) link_fail[26] = 1'b1;
    end

    // an issued request has left the model, and so has its dependency bit a cycle later
    if (dut.issued_valid_reg && model_valid[dut.issued_entry_reg]) link_fail[21] = 1'b1;

    // the P0 request is the newest of its requester
    if (p0_valid && p0_entry[SLOT_W-1:0] + 1'b1 != model_tail[p0_src]) link_fail[8] = 1'b1;

    for (entry = 0; entry < N_ENTRY; entry = entry + 1) begin
      in_p0 = p0_valid && p0_entry == entry;
      slot_offset = entry[SLOT_W-1:0] - model_head[entry / DEPTH];
      in_window = slot_offset < model_buffered[entry / DEPTH];

      // every request sits in exactly one of P0 and its buffer
      if (model_valid[entry] != in_window) link_fail[9] = 1'b1;
      if (model_valid[entry] != (dut.entry_valid_reg[entry] || in_p0)) link_fail[10] = 1'b1;
      if (dut.entry_valid_reg[entry] && in_p0) link_fail[11] = 1'b1;
      if (model_fresh[entry] != in_p0) link_fail[12] = 1'b1;
      if (dut.entry_blocked_reg[entry] != (|dut.depend_reg[entry*N_ENTRY+:N_ENTRY])) link_fail[13] = 1'b1;

      // fields
      if (dut.entry_valid_reg[entry] && (dut.entry_line_reg[entry] != {LINE_HIGH, model_line[entry]} ||
          dut.entry_set_reg[entry] != model_line[entry] || dut.entry_opcode_reg[entry] != model_opcode[entry] ||
          dut.entry_txn_id_reg[entry] != model_txn_id[entry] || dut.entry_qos_reg[entry] != model_qos[entry]))
        link_fail[14] = 1'b1;
      if (in_p0 && (dut.p0_line_reg != {LINE_HIGH, model_line[entry]} || dut.p0_set_reg != model_line[entry] ||
          dut.p0_opcode_reg != model_opcode[entry] || dut.p0_txn_id_reg != model_txn_id[entry] ||
          dut.p0_qos_reg != model_qos[entry]))
        link_fail[15] = 1'b1;

      // A buffered request depends exactly on the older buffered requests of its line, and for one
      // cycle more on one that has just issued.
      for (other = 0; other < N_ENTRY; other = other + 1) begin
        same_line = model_line[other] == model_line[entry];
        if (model_before[other*N_ENTRY+entry] && model_before[entry*N_ENTRY+other]) link_fail[16] = 1'b1;
        if (other == entry && model_before[other*N_ENTRY+entry]) link_fail[22] = 1'b1;
        if (model_valid[entry] && model_valid[other] && other != entry &&
            model_before[other*N_ENTRY+entry] == model_before[entry*N_ENTRY+other])
          link_fail[23] = 1'b1;
        if (in_p0 && other != entry && model_valid[other] && !dut.entry_valid_reg[other]) link_fail[24] = 1'b1;
        if (in_p0 && dut.entry_valid_reg[other] && !model_before[other*N_ENTRY+entry]) link_fail[25] = 1'b1;
        if (model_valid[entry] && model_valid[other] && other != entry && (other / DEPTH) == (entry / DEPTH) &&
            model_before[other*N_ENTRY+entry] != ((other[SLOT_W-1:0] - model_head[entry / DEPTH]) <
            slot_offset))
          link_fail[17] = 1'b1;
        if (dut.entry_valid_reg[entry] && dut.depend_reg[entry*N_ENTRY+other] &&
            !(dut.entry_valid_reg[other] && model_before[other*N_ENTRY+entry] && same_line) &&
            !(dut.issued_valid_reg && dut.issued_entry_reg == other && model_released[entry]))
          link_fail[18] = 1'b1;
        if (dut.entry_valid_reg[entry] && model_valid[other] && model_before[other*N_ENTRY+entry] && same_line &&
            !dut.depend_reg[entry*N_ENTRY+other])
          link_fail[19] = 1'b1;
      end
    end
  end

  a_link :
  assert property (@(posedge clk) !rst_n || !started || link_ok);

  // same-line order and issue of a buffered request
  a_issue_known :
  assert property (@(posedge clk) !rst_n || GROUP != ORDER || !issue || issue_known);

  a_same_line_order :
  assert property (@(posedge clk) !rst_n || GROUP != ORDER || !issue || !issue_overtakes);

  // credits never exceed the buffer, so it never overflows
  a_credit_bound :
  assert property (@(posedge clk) !rst_n || GROUP != CREDIT || credits_ok);

  // every request sent with a credit is accepted, no other
  a_accept_exact :
  assert property (@(posedge clk) !rst_n || GROUP != CREDIT || !started ||
      (evt_req_accept == model_accept_last));

  // progress
  a_offer :
  assert property (@(posedge clk) !rst_n || GROUP != OFFER || !(|head_open) || new_valid);

  // No credit takes a requester beyond its limit, and one below it is never passed over for two
  // cycles running.
  a_throttle_limit :
  assert property (@(posedge clk) !rst_n || GROUP != THROTTLE || over_limit == 0);

  a_throttle_return :
  assert property (@(posedge clk) !rst_n || GROUP != THROTTLE || (owed & owed_last) == 0);

endmodule

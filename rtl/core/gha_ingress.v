// Request ingress and QoS arbiter
//
// Each requester has its own buffer of request-credit entries, filled from the single request
// port and drained in order from its head. An arriving request records every buffered request of
// the same line as a dependency and stays ineligible until all of them have issued, so one line's
// requests reach the pipeline in port order. The port only settles credits and the error log in
// the arrival cycle, and registers the request in P0. From there it is compared, written to its
// buffer and entered in the age order, or, when every buffer is empty, offered at once. Among the
// eligible heads that pass their bank, set and tracker checks we offer the highest QoS class first
// and the oldest request within it.
`include "gha_defs.vh"

module gha_ingress #(
    parameter N_REQ   = 16,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,

    // request port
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

    // membership and overrides
    input wire sweep_done,
    input wire [N_REQ-1:0] online,
    input wire [N_REQ-1:0] credit_grant,
    input wire throttle_en,
    input wire [$clog2(N_REQ)-1:0] throttle_req,
    input wire [2:0] throttle_limit,
    input wire [7:0] age_limit,

    // issue checks
    input wire [`GHA_SF_BANKS-1:0] issue_bank_ok,
    input wire [`GHA_SF_BANKS-1:0] pipe_set_valid,
    input wire [`GHA_SF_BANKS*$clog2(SF_SETS)-1:0] pipe_set,
    input wire [N_REQ-1:0] trk_can_alloc,

    // candidate to the issue pick
    output wire new_valid,
    output reg [`GHA_REQ_OP_W-1:0] new_opcode,
    output reg [$clog2(N_REQ)-1:0] new_src,
    output reg [`GHA_TXN_W-1:0] new_txn_id,
    output reg [`GHA_QOS_W-1:0] new_qos,
    output reg [`GHA_LINE_W-1:0] new_line,
    output reg [$clog2(SF_SETS)-1:0] new_set,
    output reg [`GHA_ATOP_W-1:0] new_atomic_op,
    output reg [`GHA_ATSIZE_W-1:0] new_atomic_size,
    output reg [`GHA_OFFSET_W-1:0] new_atomic_offset,
    output reg new_malformed,
    output reg new_stash,
    output reg [`GHA_NODE_W-1:0] new_stash_tgt,
    input wire new_grant,

    // domain exit
    output wire exit_accept,
    output wire [$clog2(N_REQ)-1:0] exit_src,
    output reg [N_REQ-1:0] req_pending,

    // error log and event
    output wire err_valid,
    output wire [`GHA_ERRC_W-1:0] err_class,
    output wire [$clog2(N_REQ)-1:0] err_src,
    output wire [`GHA_LINE_W-1:0] err_line,
    output wire evt_req_accept
);

  localparam REQ_W = $clog2(N_REQ);
  localparam SET_W = $clog2(SF_SETS);
  localparam TAG_W = `GHA_LINE_W - SET_W;
  localparam DEPTH = `GHA_REQ_CREDITS;
  localparam SLOT_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam N_ENTRY = N_REQ * DEPTH;
  localparam ENTRY_W = $clog2(N_ENTRY);
  localparam WAIT_W = 8;
  localparam [`GHA_QOS_W-1:0] TOP_CLASS = {`GHA_QOS_W{1'b1}};
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];
  localparam [WAIT_W-1:0] WAIT_MAX = {WAIT_W{1'b1}};

  // buffer contents, not reset
  reg [`GHA_REQ_OP_W-1:0] entry_opcode_reg[0:N_ENTRY-1];
  reg [`GHA_TXN_W-1:0] entry_txn_id_reg[0:N_ENTRY-1];
  reg [`GHA_QOS_W-1:0] entry_qos_reg[0:N_ENTRY-1];
  reg [`GHA_LINE_W-1:0] entry_line_reg[0:N_ENTRY-1];
  reg [SET_W-1:0] entry_set_reg[0:N_ENTRY-1];
  reg [`GHA_ATOP_W-1:0] entry_atomic_op_reg[0:N_ENTRY-1];
  reg [`GHA_ATSIZE_W-1:0] entry_atomic_size_reg[0:N_ENTRY-1];
  reg [`GHA_OFFSET_W-1:0] entry_atomic_offset_reg[0:N_ENTRY-1];
  reg [N_ENTRY-1:0] entry_malformed_reg;
  reg [N_ENTRY-1:0] entry_stash_reg;
  reg [`GHA_NODE_W-1:0] entry_stash_tgt_reg[0:N_ENTRY-1];

  // buffer control
  reg [N_ENTRY-1:0] entry_valid_reg;
  reg [N_ENTRY-1:0] entry_valid_next;
  reg [N_ENTRY-1:0] entry_blocked_reg;
  reg [N_ENTRY-1:0] entry_blocked_next;
  reg [N_ENTRY*N_ENTRY-1:0] depend_reg;
  reg [N_ENTRY*N_ENTRY-1:0] depend_next;
  reg [N_ENTRY*WAIT_W-1:0] wait_reg;
  reg [N_ENTRY*WAIT_W-1:0] wait_next;
  reg [N_ENTRY-1:0] promoted_reg;
  reg [N_ENTRY-1:0] promoted_next;
  reg issued_valid_reg;
  reg [ENTRY_W-1:0] issued_entry_reg;

  // P0 capture of the accepted request
  reg p0_valid_reg;
  reg [ENTRY_W-1:0] p0_entry_reg;
  reg [`GHA_REQ_OP_W-1:0] p0_opcode_reg;
  reg [`GHA_TXN_W-1:0] p0_txn_id_reg;
  reg [`GHA_QOS_W-1:0] p0_qos_reg;
  reg [`GHA_LINE_W-1:0] p0_line_reg;
  reg [SET_W-1:0] p0_set_reg;
  reg [`GHA_ATOP_W-1:0] p0_atomic_op_reg;
  reg [`GHA_ATSIZE_W-1:0] p0_atomic_size_reg;
  reg [`GHA_OFFSET_W-1:0] p0_atomic_offset_reg;
  reg p0_malformed_reg;
  reg p0_stash_reg;
  reg [`GHA_NODE_W-1:0] p0_stash_tgt_reg;

  // per-requester state
  reg [N_REQ*SLOT_W-1:0] read_ptr_reg;
  reg [N_REQ*SLOT_W-1:0] read_ptr_next;
  reg [N_REQ*SLOT_W-1:0] write_ptr_reg;
  reg [N_REQ*SLOT_W-1:0] write_ptr_next;
  reg [N_REQ*COUNT_W-1:0] count_reg;
  reg [N_REQ*COUNT_W-1:0] count_next;
  reg [N_REQ*COUNT_W-1:0] credit_out_reg;
  reg [N_REQ*COUNT_W-1:0] credit_out_next;
  reg [N_REQ-1:0] member_reg;
  reg [N_REQ-1:0] member_next;
  reg [N_REQ-1:0] credit_return_reg;
  reg [N_REQ-1:0] credit_return_next;

  // logged drop and event
  reg err_valid_reg;
  reg [`GHA_ERRC_W-1:0] err_class_reg;
  reg [REQ_W-1:0] err_src_reg;
  reg [`GHA_LINE_W-1:0] err_line_reg;
  reg evt_req_accept_reg;

  integer req;
  integer other;
  integer entry;

  // arrival decode
  wire [`GHA_LINE_W-1:0] arrival_line = s_req_addr[`GHA_ADDR_W-1:`GHA_OFFSET_W];
  wire [REQ_W-1:0] arrival_src = s_req_src[REQ_W-1:0];
  wire [`GHA_OFFSET_W-1:0] arrival_offset = s_req_addr[`GHA_OFFSET_W-1:0];

  // Malformed atomics are marked here and never join a chain, so they are answered at their
  // first pass. Non-atomic requests keep zero fields whatever the port carries.
  wire arrival_atomic = (s_req_opcode >= `GHA_REQ_ATOMIC_STORE) &&
      (s_req_opcode <= `GHA_REQ_ATOMIC_COMPARE);
  wire arrival_compare = (s_req_opcode == `GHA_REQ_ATOMIC_COMPARE);
  wire arrival_swap = (s_req_opcode == `GHA_REQ_ATOMIC_SWAP);
  wire [`GHA_ATSIZE_W-1:0] size_max = arrival_compare ? `GHA_ATSIZE_16 : `GHA_ATSIZE_8;
  reg [`GHA_OFFSET_W-1:0] size_mask;
  always @(*) begin
    case (s_req_size)
      `GHA_ATSIZE_1: size_mask = 6'h00;
      `GHA_ATSIZE_2: size_mask = 6'h01;
      `GHA_ATSIZE_4: size_mask = 6'h03;
      `GHA_ATSIZE_8: size_mask = 6'h07;
      default: size_mask = 6'h0f;
    endcase
  end
  wire size_bad = (s_req_size > size_max);
  wire align_bad = |(arrival_offset & size_mask);
  wire operation_bad = (arrival_compare || arrival_swap) && (s_req_atomic_op != `GHA_ATOP_ADD);
  wire arrival_malformed = arrival_atomic && (size_bad || align_bad || operation_bad);

  // A StashOnce always carries a stash and a WriteUnique carries one when stash_valid is set. The
  // stash fields of every other request are ignored, and a request without a stash keeps a zero
  // target. The target is checked at the decision, not here.
  wire arrival_write_unique = (s_req_opcode == `GHA_REQ_WRITE_UNIQUE_FULL) ||
      (s_req_opcode == `GHA_REQ_WRITE_UNIQUE_PTL);
  wire arrival_stash_once = (s_req_opcode == `GHA_REQ_STASH_ONCE_SHARED) ||
      (s_req_opcode == `GHA_REQ_STASH_ONCE_UNIQUE);
  wire arrival_stash = arrival_stash_once || (arrival_write_unique && s_req_stash_valid);
  wire arrival_src_ok;

  generate
    if (`GHA_NODE_W > REQ_W) begin : g_src_high
      assign arrival_src_ok = (s_req_src[`GHA_NODE_W-1:REQ_W] == {(`GHA_NODE_W - REQ_W) {1'b0}});
    end else begin : g_src_full
      assign arrival_src_ok = 1'b1;
    end
  endgenerate

  // A requester whose DomainExit was accepted has left the domain as far as new requests go.
  wire arrival_online = arrival_src_ok && online[arrival_src] &&
      (member_reg[arrival_src] || credit_grant[arrival_src]);

  // A pulse is decided a cycle ahead, under the limit of that cycle. When a lower LIMIT has taken
  // effect since, we drop the pulse and take the credit off the count, because the new limit
  // already governs the returns of this cycle.
  reg [N_REQ-1:0] withdraw;
  reg [N_REQ*COUNT_W-1:0] credit_held;
  reg [COUNT_W-1:0] limit_now;
  always @(*) begin
    limit_now = (throttle_limit < FULL_COUNT) ? throttle_limit[COUNT_W-1:0] : FULL_COUNT;
    for (req = 0; req < N_REQ; req = req + 1) begin
      withdraw[req] = credit_return_reg[req] && throttle_en && (throttle_req == req[REQ_W-1:0]) &&
          (credit_out_reg[req*COUNT_W+:COUNT_W] + count_reg[req*COUNT_W+:COUNT_W] +
           {{(COUNT_W - 1) {1'b0}}, p0_valid_reg && (p0_entry_reg[ENTRY_W-1:SLOT_W] == req[REQ_W-1:0])} > limit_now);
      credit_held[req*COUNT_W+:COUNT_W] = credit_out_reg[req*COUNT_W+:COUNT_W] -
          {{(COUNT_W - 1) {1'b0}}, withdraw[req]};
    end
  end

  // state of the arriving requester
  reg [COUNT_W-1:0] arrival_credit;
  reg [SLOT_W-1:0] arrival_write_ptr;
  always @(*) begin
    arrival_credit = {COUNT_W{1'b0}};
    arrival_write_ptr = {SLOT_W{1'b0}};
    for (req = 0; req < N_REQ; req = req + 1) begin
      if (arrival_src == req[REQ_W-1:0]) begin
        arrival_credit = credit_held[req*COUNT_W+:COUNT_W];
        arrival_write_ptr = write_ptr_reg[req*SLOT_W+:SLOT_W];
      end
    end
  end

  // Credits left over from before a domain entry are forfeit, also in the cycle of the entry
  // itself.
  wire arrival_has_credit = (arrival_credit != {COUNT_W{1'b0}}) && !credit_grant[arrival_src];
  wire accept = s_req_valid && arrival_online && arrival_has_credit;
  wire drop_offline = s_req_valid && !arrival_online;
  wire drop_credit = s_req_valid && arrival_online && !arrival_has_credit;
  wire accept_exit = accept && (s_req_opcode == `GHA_REQ_DOMAIN_EXIT);
  wire [ENTRY_W-1:0] accept_entry = {arrival_src, arrival_write_ptr};

  wire [SET_W-1:0] arrival_set;
  wire [TAG_W-1:0] arrival_tag_unused;
  wire [`GHA_LINE_W-1:0] rebuild_unused;

  gha_set_index #(
      .SF_SETS(SF_SETS)
  ) u_set_index (
      .line(arrival_line),
      .set(arrival_set),
      .tag(arrival_tag_unused),
      .rebuild_set({SET_W{1'b0}}),
      .rebuild_tag({TAG_W{1'b0}}),
      .rebuild_line(rebuild_unused)
  );

  // P0 request
  wire [REQ_W-1:0] p0_src = p0_entry_reg[ENTRY_W-1:SLOT_W];
  wire [N_ENTRY-1:0] p0_onehot = p0_valid_reg ? ({{(N_ENTRY - 1) {1'b0}}, 1'b1} << p0_entry_reg) :
      {N_ENTRY{1'b0}};
  wire any_buffered = |entry_valid_reg;

  // same-line compare against every buffered request
  reg [N_ENTRY-1:0] p0_match;
  always @(*) begin
    for (entry = 0; entry < N_ENTRY; entry = entry + 1) begin
      p0_match[entry] = entry_valid_reg[entry] && (entry_line_reg[entry] == p0_line_reg);
    end
  end

  // With every buffer empty no request can be ahead of the P0 request, so it needs no compare.
  reg p0_set_busy;
  always @(*) begin
    p0_set_busy = 1'b0;
    for (entry = 0; entry < `GHA_SF_BANKS; entry = entry + 1) begin
      if (pipe_set_valid[entry] && (pipe_set[entry*SET_W+:SET_W] == p0_set_reg)) begin
        p0_set_busy = 1'b1;
      end
    end
  end

  wire bypass = p0_valid_reg && !any_buffered && issue_bank_ok[p0_set_reg[`GHA_SF_BANK_W-1:0]] &&
      !p0_set_busy && trk_can_alloc[p0_src];

  // arrival order of every entry
  wire [N_ENTRY-1:0] arrive_onehot = p0_onehot;
  wire [N_ENTRY*N_ENTRY-1:0] entry_older;
  wire [N_ENTRY-1:0] entry_oldest_unused;

  // QoS class ranks ahead of age here, so only the order bits of the matrix are used.
  gha_age_matrix #(
      .N(N_ENTRY)
  ) u_age (
      .clk(clk),
      .rst_n(rst_n),
      .arrive(arrive_onehot),
      .request({N_ENTRY{1'b0}}),
      .grant(entry_oldest_unused),
      .older(entry_older)
  );

  // head of each buffer
  reg [ENTRY_W-1:0] head_entry[0:N_REQ-1];
  reg [N_REQ-1:0] head_valid;
  reg [N_REQ-1:0] head_ready;
  reg [N_REQ*`GHA_QOS_W-1:0] head_class;
  reg [N_REQ*SET_W-1:0] head_set;
  reg [N_REQ-1:0] head_bank_ok;
  reg [N_REQ-1:0] head_set_busy;
  reg [N_REQ-1:0] candidate;
  reg [`GHA_QOS_W-1:0] class_req;
  reg [`GHA_QOS_W-1:0] class_other;
  reg head_older;
  reg [N_REQ-1:0] beats;
  reg [N_REQ-1:0] pick;

  always @(*) begin
    for (req = 0; req < N_REQ; req = req + 1) begin
      head_entry[req] = {req[REQ_W-1:0], read_ptr_reg[req*SLOT_W+:SLOT_W]};
      head_valid[req] = (count_reg[req*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}});
      head_ready[req] = head_valid[req] && !entry_blocked_reg[head_entry[req]];
      head_class[req*`GHA_QOS_W+:`GHA_QOS_W] = promoted_reg[head_entry[req]] ? TOP_CLASS : entry_qos_reg[head_entry[req]];
      head_set[req*SET_W+:SET_W] = entry_set_reg[head_entry[req]];
    end
  end

  // bank slot, set interlock and tracker checks
  integer stage;
  always @(*) begin
    for (req = 0; req < N_REQ; req = req + 1) begin
      head_bank_ok[req]  = issue_bank_ok[head_set[req*SET_W+:`GHA_SF_BANK_W]];
      head_set_busy[req] = 1'b0;
      for (stage = 0; stage < `GHA_SF_BANKS; stage = stage + 1) begin
        if (pipe_set_valid[stage] && (pipe_set[stage*SET_W+:SET_W] == head_set[req*SET_W+:SET_W])) begin
          head_set_busy[req] = 1'b1;
        end
      end
      candidate[req] = head_ready[req] && head_bank_ok[req] && !head_set_busy[req] && trk_can_alloc[req];
    end
  end

  // Age order between two heads. Only the two read pointers select, so we cut the slice of the
  // matrix that belongs to the pair first and keep each read a small multiplexer.
  reg [DEPTH*DEPTH-1:0] pair_older;
  reg [N_REQ*N_REQ-1:0] head_pair_older;
  integer slot;
  integer other_slot;
  always @(*) begin
    for (req = 0; req < N_REQ; req = req + 1) begin
      for (other = 0; other < N_REQ; other = other + 1) begin
        for (slot = 0; slot < DEPTH; slot = slot + 1) begin
          for (other_slot = 0; other_slot < DEPTH; other_slot = other_slot + 1) begin
            pair_older[slot*DEPTH+other_slot] =
                entry_older[(req*DEPTH+slot)*N_ENTRY+other*DEPTH+other_slot];
          end
        end
        head_pair_older[req*N_REQ+other] =
            pair_older[{read_ptr_reg[req*SLOT_W+:SLOT_W], read_ptr_reg[other*SLOT_W+:SLOT_W]}];
      end
    end
  end

  // highest class first, oldest within the class
  always @(*) begin
    for (req = 0; req < N_REQ; req = req + 1) begin
      class_req = head_class[req*`GHA_QOS_W+:`GHA_QOS_W];
      for (other = 0; other < N_REQ; other = other + 1) begin
        class_other = head_class[other*`GHA_QOS_W+:`GHA_QOS_W];
        head_older  = head_pair_older[req*N_REQ+other];
        if (other == req) begin
          beats[other] = 1'b1;
        end else begin
          beats[other] = !candidate[other] || (class_req > class_other) ||
              ((class_req == class_other) && head_older);
        end
      end
      pick[req] = candidate[req] && (&beats);
    end
  end

  // A bypass is only offered with every buffer empty, when no head is a candidate.
  assign new_valid = (|candidate) || bypass;

  always @(*) begin
    new_opcode = {`GHA_REQ_OP_W{1'b0}};
    new_src = {REQ_W{1'b0}};
    new_txn_id = {`GHA_TXN_W{1'b0}};
    new_qos = {`GHA_QOS_W{1'b0}};
    new_line = {`GHA_LINE_W{1'b0}};
    new_set = {SET_W{1'b0}};
    new_atomic_op = {`GHA_ATOP_W{1'b0}};
    new_atomic_size = {`GHA_ATSIZE_W{1'b0}};
    new_atomic_offset = {`GHA_OFFSET_W{1'b0}};
    new_malformed = 1'b0;
    new_stash = 1'b0;
    new_stash_tgt = {`GHA_NODE_W{1'b0}};
    if (!any_buffered) begin
      new_opcode = p0_opcode_reg;
      new_src = p0_src;
      new_txn_id = p0_txn_id_reg;
      new_qos = p0_qos_reg;
      new_line = p0_line_reg;
      new_set = p0_set_reg;
      new_atomic_op = p0_atomic_op_reg;
      new_atomic_size = p0_atomic_size_reg;
      new_atomic_offset = p0_atomic_offset_reg;
      new_malformed = p0_malformed_reg;
      new_stash = p0_stash_reg;
      new_stash_tgt = p0_stash_tgt_reg;
    end
    for (req = 0; req < N_REQ; req = req + 1) begin
      if (pick[req]) begin
        new_opcode = new_opcode | entry_opcode_reg[head_entry[req]];
        new_src = new_src | req[REQ_W-1:0];
        new_txn_id = new_txn_id | entry_txn_id_reg[head_entry[req]];
        new_qos = new_qos | entry_qos_reg[head_entry[req]];
        new_line = new_line | entry_line_reg[head_entry[req]];
        new_set = new_set | head_set[req*SET_W+:SET_W];
        new_atomic_op = new_atomic_op | entry_atomic_op_reg[head_entry[req]];
        new_atomic_size = new_atomic_size | entry_atomic_size_reg[head_entry[req]];
        new_atomic_offset = new_atomic_offset | entry_atomic_offset_reg[head_entry[req]];
        new_malformed = new_malformed | entry_malformed_reg[head_entry[req]];
        new_stash = new_stash | entry_stash_reg[head_entry[req]];
        new_stash_tgt = new_stash_tgt | entry_stash_tgt_reg[head_entry[req]];
      end
    end
  end

  wire issue = new_valid && new_grant;
  wire issue_bypass = issue && !any_buffered;
  wire issue_buffered = issue && any_buffered;
  wire [ENTRY_W-1:0] issue_entry = head_entry[new_src];
  wire p0_write = p0_valid_reg && !issue_bypass;

  // buffer pointers and credits
  reg push;
  reg pop;
  reg store;
  reg pending;
  reg throttled;
  reg [COUNT_W-1:0] credit_limit;
  reg [COUNT_W-1:0] outstanding;
  reg [COUNT_W-1:0] count_now;
  reg [COUNT_W-1:0] credit_now;

  always @(*) begin
    for (req = 0; req < N_REQ; req = req + 1) begin
      // The slot is taken on the port, the request is counted in its buffer from P0, and a
      // bypass leaves the slot again in the same cycle.
      push = accept && (arrival_src == req[REQ_W-1:0]);
      pending = p0_valid_reg && (p0_src == req[REQ_W-1:0]);
      store = pending && !issue_bypass;
      pop = (issue_buffered && pick[req]) || (issue_bypass && pending);
      count_now = count_reg[req*COUNT_W+:COUNT_W];
      credit_now = credit_held[req*COUNT_W+:COUNT_W];

      read_ptr_next[req*SLOT_W+:SLOT_W] = read_ptr_reg[req*SLOT_W+:SLOT_W] + {{(SLOT_W - 1) {1'b0}}, pop};
      write_ptr_next[req*SLOT_W+:SLOT_W] = write_ptr_reg[req*SLOT_W+:SLOT_W] + {{(SLOT_W - 1) {1'b0}}, push};
      count_next[req*COUNT_W+:COUNT_W] = count_now + {{(COUNT_W - 1) {1'b0}}, store} -
          {{(COUNT_W - 1) {1'b0}}, issue_buffered && pick[req]};

      // An entry that is not with the requester, not in P0 and not buffered is owed back to it.
      throttled = throttle_en && (throttle_req == req[REQ_W-1:0]) && (throttle_limit < FULL_COUNT);
      credit_limit = throttled ? throttle_limit[COUNT_W-1:0] : FULL_COUNT;
      outstanding = credit_now + count_now + {{(COUNT_W - 1) {1'b0}}, pending};
      credit_return_next[req] = sweep_done && member_reg[req] && online[req] && !credit_grant[req] &&
          !(push && accept_exit) && (outstanding < credit_limit);

      // A requester rejoining the domain starts with no credits and gets a full set back.
      if (credit_grant[req]) begin
        credit_out_next[req*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      end else begin
        credit_out_next[req*COUNT_W+:COUNT_W] = credit_now + {{(COUNT_W - 1) {1'b0}}, credit_return_next[req]} -
            {{(COUNT_W - 1) {1'b0}}, push};
      end
      if (credit_grant[req]) begin
        member_next[req] = 1'b1;
      end else if (push && accept_exit) begin
        member_next[req] = 1'b0;
      end else begin
        member_next[req] = member_reg[req];
      end
    end
  end

  // Age promotion counts the cycles since the request was on the port, saturating. The count
  // starts at P0, one cycle after the port.
  localparam [WAIT_W-1:0] WAIT_FIRST = 2;
  reg [WAIT_W-1:0] wait_step;
  wire promote_first = (age_limit != 8'd0) && (age_limit <= WAIT_FIRST);
  always @(*) begin
    for (entry = 0; entry < N_ENTRY; entry = entry + 1) begin
      wait_step = wait_reg[entry*WAIT_W+:WAIT_W];
      if (wait_step != WAIT_MAX) begin
        wait_step = wait_step + 1'b1;
      end
      if (p0_onehot[entry]) begin
        wait_next[entry*WAIT_W+:WAIT_W] = WAIT_FIRST;
        promoted_next[entry] = promote_first;
      end else begin
        wait_next[entry*WAIT_W+:WAIT_W] = wait_step;
        promoted_next[entry] = (age_limit != 8'd0) && (wait_step >= age_limit);
      end
    end
  end

  // Dependencies on an issued entry are cleared one cycle late to keep the grant off this path. That
  // costs nothing because a same-line successor is held by the set interlock for longer anyway.
  reg [N_ENTRY-1:0] clear_column;
  always @(*) begin
    clear_column = issued_valid_reg ? ({{(N_ENTRY - 1) {1'b0}}, 1'b1} << issued_entry_reg) : {N_ENTRY{1'b0}};
    entry_valid_next = entry_valid_reg;
    if (issue_buffered) begin
      entry_valid_next[issue_entry] = 1'b0;
    end
    if (p0_write) begin
      entry_valid_next[p0_entry_reg] = 1'b1;
    end
    for (entry = 0; entry < N_ENTRY; entry = entry + 1) begin
      if (p0_onehot[entry]) begin
        depend_next[entry*N_ENTRY+:N_ENTRY] = p0_match;
      end else begin
        depend_next[entry*N_ENTRY+:N_ENTRY] = depend_reg[entry*N_ENTRY+:N_ENTRY] & ~clear_column;
      end
      entry_blocked_next[entry] = |depend_next[entry*N_ENTRY+:N_ENTRY];
    end
  end

  // control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {N_ENTRY{1'b0}};
      entry_blocked_reg <= {N_ENTRY{1'b0}};
      depend_reg <= {(N_ENTRY * N_ENTRY) {1'b0}};
      issued_valid_reg <= 1'b0;
      issued_entry_reg <= {ENTRY_W{1'b0}};
      p0_valid_reg <= 1'b0;
      p0_entry_reg <= {ENTRY_W{1'b0}};
      read_ptr_reg <= {(N_REQ * SLOT_W) {1'b0}};
      write_ptr_reg <= {(N_REQ * SLOT_W) {1'b0}};
      count_reg <= {(N_REQ * COUNT_W) {1'b0}};
      credit_out_reg <= {(N_REQ * COUNT_W) {1'b0}};
      member_reg <= {N_REQ{1'b0}};
      credit_return_reg <= {N_REQ{1'b0}};
      wait_reg <= {(N_ENTRY * WAIT_W) {1'b0}};
      promoted_reg <= {N_ENTRY{1'b0}};
      err_valid_reg <= 1'b0;
      err_class_reg <= `GHA_ERRC_NONE;
      err_src_reg <= {REQ_W{1'b0}};
      err_line_reg <= {`GHA_LINE_W{1'b0}};
      evt_req_accept_reg <= 1'b0;
    end else begin
      entry_valid_reg <= entry_valid_next;
      entry_blocked_reg <= entry_blocked_next;
      depend_reg <= depend_next;
      issued_valid_reg <= issue_buffered;
      issued_entry_reg <= issue_entry;
      p0_valid_reg <= accept;
      p0_entry_reg <= accept_entry;
      read_ptr_reg <= read_ptr_next;
      write_ptr_reg <= write_ptr_next;
      count_reg <= count_next;
      credit_out_reg <= credit_out_next;
      member_reg <= member_next;
      credit_return_reg <= credit_return_next;
      wait_reg <= wait_next;
      promoted_reg <= promoted_next;
      err_valid_reg <= drop_offline || drop_credit;
      if (drop_offline || drop_credit) begin
        err_class_reg <= drop_offline ? `GHA_ERRC_REQ_OFFLINE : `GHA_ERRC_REQ_CREDIT;
        err_src_reg   <= arrival_src;
        err_line_reg  <= arrival_line;
      end
      evt_req_accept_reg <= accept;
    end
  end

  // request capture
  always @(posedge clk) begin
    p0_opcode_reg <= s_req_opcode;
    p0_txn_id_reg <= s_req_txn_id;
    p0_qos_reg <= s_req_qos;
    p0_line_reg <= arrival_line;
    p0_set_reg <= arrival_set;
    p0_atomic_op_reg <= arrival_atomic ? s_req_atomic_op : {`GHA_ATOP_W{1'b0}};
    p0_atomic_size_reg <= arrival_atomic ? s_req_size : {`GHA_ATSIZE_W{1'b0}};
    p0_atomic_offset_reg <= arrival_atomic ? arrival_offset : {`GHA_OFFSET_W{1'b0}};
    p0_malformed_reg <= arrival_malformed;
    p0_stash_reg <= arrival_stash;
    p0_stash_tgt_reg <= arrival_stash ? s_req_stash_tgt : {`GHA_NODE_W{1'b0}};
  end

  // The fields are written even under a bypass, which leaves the slot invalid, so that the grant
  // stays off the write enables.
  always @(posedge clk) begin
    if (p0_valid_reg) begin
      entry_opcode_reg[p0_entry_reg] <= p0_opcode_reg;
      entry_txn_id_reg[p0_entry_reg] <= p0_txn_id_reg;
      entry_qos_reg[p0_entry_reg] <= p0_qos_reg;
      entry_line_reg[p0_entry_reg] <= p0_line_reg;
      entry_set_reg[p0_entry_reg] <= p0_set_reg;
      entry_atomic_op_reg[p0_entry_reg] <= p0_atomic_op_reg;
      entry_atomic_size_reg[p0_entry_reg] <= p0_atomic_size_reg;
      entry_atomic_offset_reg[p0_entry_reg] <= p0_atomic_offset_reg;
      entry_malformed_reg[p0_entry_reg] <= p0_malformed_reg;
      entry_stash_reg[p0_entry_reg] <= p0_stash_reg;
      entry_stash_tgt_reg[p0_entry_reg] <= p0_stash_tgt_reg;
    end
  end

  assign exit_accept = accept_exit;
  assign exit_src = arrival_src;

  always @(*) begin
    for (req = 0; req < N_REQ; req = req + 1) begin
      req_pending[req] = (count_reg[req*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}});
    end
  end

  assign s_req_crd_rtn = credit_return_reg & ~withdraw;
  assign err_valid = err_valid_reg;
  assign err_class = err_class_reg;
  assign err_src = err_src_reg;
  assign err_line = err_line_reg;
  assign evt_req_accept = evt_req_accept_reg;

endmodule

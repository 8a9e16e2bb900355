// Assertions of the domain exit walk
`include "gha_defs.vh"

module gha_bie_walk_checker #(
    parameter N_REQ   = 16,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,

    // walk
    input wire walk_issue,
    input wire walk_redo,
    input wire [$clog2(SF_SETS)-1:0] walk_set,
    input wire pass_start,
    input wire pass_over,
    input wire redo_push,
    input wire redo_full,
    input wire queue_full,
    input wire quiet_state,
    input wire [$clog2(N_REQ)-1:0] active,
    input wire first_start,
    input wire [$clog2(N_REQ)-1:0] first_req,

    // request port P0 register and buffers
    input wire p0_valid,
    input wire [$clog2(N_REQ)-1:0] p0_src,
    input wire [`GHA_REQ_OP_W-1:0] p0_opcode,
    input wire [N_REQ-1:0] req_pending,

    // exit state
    input wire exit_accept,
    input wire [$clog2(N_REQ)-1:0] exit_src,
    input wire [N_REQ-1:0] exiting,
    input wire [N_REQ-1:0] exit_done,
    input wire [N_REQ-1:0] dom_ack,
    input wire [N_REQ-1:0] req_live,
    input wire [N_REQ-1:0] wr_bits,

    // row writes as they reach the RAM
    input wire s6_write,
    input wire [$clog2(SF_SETS)-1:0] s6_set,
    input wire [SF_WAYS*(`GHA_LINE_W-$clog2(
SF_SETS
)+N_REQ+$clog2(
N_REQ
)+2+`GHA_ECC_W)+SF_WAYS-2:0] s6_wdata,

    // snoops to and answers from the requesters
    input wire m_snp_valid,
    input wire [`GHA_NODE_W-1:0] m_snp_tgt,
    input wire m_snp_ack_to_req,
    input wire s_rsp_valid,
    input wire [`GHA_RSP_OP_W-1:0] s_rsp_opcode,
    input wire [`GHA_NODE_W-1:0] s_rsp_src
);

  localparam REQ_W = $clog2(N_REQ);
  localparam SET_W = $clog2(SF_SETS);
  localparam TAG_W = `GHA_LINE_W - SET_W;
  localparam F_VALID = 0;
  localparam F_PRESENCE = 1 + TAG_W;
  localparam CW = F_PRESENCE + N_REQ + 1 + REQ_W + `GHA_ECC_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // queues never overflow, one exit a requester at a time
  a_redo_room :
  assert property (redo_push |-> !redo_full);
  a_queue_room :
  assert property (exit_accept |-> !queue_full);
  a_one_exit :
  assert property (exit_accept |-> !exiting[exit_src]);
  a_done_exiting :
  assert property (exit_done != '0 |-> $onehot(exit_done) && ((exit_done & exiting) == exit_done));

  // One pass reads every set exactly once in its own turn; redo reads come on top.
  reg [SF_SETS-1:0] visited_reg;
  reg visit_twice_reg;
  always @(posedge clk) begin
    if (!rst_n || pass_start) begin
      visited_reg <= '0;
      visit_twice_reg <= 1'b0;
    end else if (walk_issue && !walk_redo) begin
      visit_twice_reg <= visited_reg[walk_set];
      visited_reg[walk_set] <= 1'b1;
    end else begin
      visit_twice_reg <= 1'b0;
    end
  end

  a_visit_once :
  assert property (!visit_twice_reg);
  a_pass_whole :
  assert property (pass_over |-> &visited_reg);

  // The first pass starts only when every earlier request of the requester has left the request
  // buffer, the one in P0 included. The DomainExit itself may still be there.
  a_first_pass_after_requests :
  assert property (first_start |-> !req_pending[first_req] &&
      !(p0_valid && p0_src == first_req && p0_opcode != `GHA_REQ_DOMAIN_EXIT));

  // Once the requester is left out of the decisions, nothing sets its bit again.
  a_quiet_no_write :
  assert property (quiet_state |-> !wr_bits[active]);

  // Entries of the filter that hold each requester, counted from the row writes. The sweep after
  // reset empties every row, so the count starts at zero.
  reg [N_REQ-1:0] shadow[0:SF_SETS*SF_WAYS-1];
  int holds[N_REQ];
  bit cleared;
  reg [N_REQ-1:0] new_bits;
  reg [N_REQ-1:0] old_bits;
  integer way;
  integer req;
  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!cleared) begin
        for (index = 0; index < SF_SETS * SF_WAYS; index = index + 1) begin
          shadow[index] = '0;
        end
        for (req = 0; req < N_REQ; req = req + 1) begin
          holds[req] = 0;
        end
        cleared = 1'b1;
      end
    end else begin
      cleared = 1'b0;
      if (s6_write) begin
        for (way = 0; way < SF_WAYS; way = way + 1) begin
          new_bits = s6_wdata[way*CW+F_VALID] ? s6_wdata[way*CW+F_PRESENCE+:N_REQ] : '0;
          old_bits = shadow[s6_set*SF_WAYS+way];
          for (req = 0; req < N_REQ; req = req + 1) begin
            holds[req] = holds[req] + int'(new_bits[req]) - int'(old_bits[req]);
          end
          shadow[s6_set*SF_WAYS+way] = new_bits;
        end
      end
    end
  end

  // Home-directed snoops to each requester that have not been answered yet. A SnpRespPull answers
  // a stash snoop as a SnpResp does, and the stash itself is then held by req_live.
  int unanswered[N_REQ];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (req = 0; req < N_REQ; req = req + 1) begin
        unanswered[req] = 0;
      end
    end else begin
      if (m_snp_valid && !m_snp_ack_to_req) begin
        unanswered[m_snp_tgt[REQ_W-1:0]] = unanswered[m_snp_tgt[REQ_W-1:0]] + 1;
      end
      if (s_rsp_valid && ((s_rsp_opcode == `GHA_RSP_SNP_RESP) ||
          (s_rsp_opcode == `GHA_RSP_SNP_RESP_PULL))) begin
        unanswered[s_rsp_src[REQ_W-1:0]] = unanswered[s_rsp_src[REQ_W-1:0]] - 1;
      end
    end
  end

  // dom_ack falls only when nothing names the requester any more, and no snoop follows
  genvar r;
  generate
    for (r = 0; r < N_REQ; r = r + 1) begin : g_req
      a_done_filter :
      assert property (exit_done[r] |-> holds[r] == 0);
      a_done_live :
      assert property (exit_done[r] |-> !req_live[r]);
      a_done_snoops :
      assert property (exit_done[r] |-> unanswered[r] == 0);
    end
  endgenerate

  a_snoop_online :
  assert property (m_snp_valid |-> dom_ack[m_snp_tgt[REQ_W-1:0]]);

endmodule

bind gha_top gha_bie_walk_checker #(
    .N_REQ  (N_REQ),
    .SF_WAYS(SF_WAYS),
    .SF_SETS(SF_SETS)
) u_walk_checker (
    .clk(clk),
    .rst_n(rst_n),
    .walk_issue(u_walk.issue),
    .walk_redo(u_walk.use_redo),
    .walk_set(walk_set),
    .pass_start(u_walk.start || u_walk.restart),
    .pass_over(u_walk.pass_over),
    .redo_push(u_walk.redo_push),
    .redo_full(u_walk.redo_full),
    .queue_full(u_walk.queue_full),
    .quiet_state(u_walk.quiet_state),
    .active(u_walk.active_reg),
    .first_start(u_walk.start),
    .first_req(u_walk.queue_head),
    .p0_valid(u_ingress.p0_valid_reg),
    .p0_src(u_ingress.p0_src),
    .p0_opcode(u_ingress.p0_opcode_reg),
    .req_pending(req_pending),
    .exit_accept(exit_accept),
    .exit_src(exit_src),
    .exiting(exiting),
    .exit_done(exit_done),
    .dom_ack(dom_ack),
    .req_live(req_live),
    .wr_bits(u_walk.wr_bits),
    .s6_write(u_sf.s6_write_reg),
    .s6_set(u_sf.s6_set_reg),
    .s6_wdata(u_sf.s6_wdata),
    .m_snp_valid(m_snp_valid),
    .m_snp_tgt(m_snp_tgt),
    .m_snp_ack_to_req(m_snp_ack_to_req),
    .s_rsp_valid(s_rsp_valid),
    .s_rsp_opcode(s_rsp_opcode),
    .s_rsp_src(s_rsp_src)
);

// Bound assertions for ingress acceptance and offer
`include "gha_defs.vh"

module gha_ingress_offer_checker #(
    parameter N_REQ   = 16,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire s_req_valid,
    input wire [`GHA_REQ_OP_W-1:0] s_req_opcode,
    input wire [`GHA_NODE_W-1:0] s_req_src,
    input wire [`GHA_ADDR_W-1:0] s_req_addr,
    input wire [N_REQ-1:0] s_req_crd_rtn,
    input wire [N_REQ-1:0] online,
    input wire [N_REQ-1:0] credit_grant,
    input wire [`GHA_SF_BANKS-1:0] issue_bank_ok,
    input wire [`GHA_SF_BANKS-1:0] pipe_set_valid,
    input wire [`GHA_SF_BANKS*$clog2(SF_SETS)-1:0] pipe_set,
    input wire [N_REQ-1:0] trk_can_alloc,
    input wire new_valid,
    input wire new_grant,
    input wire [$clog2(N_REQ)-1:0] new_src,
    input wire evt_req_accept
);

  localparam REQ_W = $clog2(N_REQ);
  localparam SET_W = $clog2(SF_SETS);
  localparam LINE_W = `GHA_LINE_W;
  localparam DEPTH = `GHA_REQ_CREDITS;
  localparam N_ENTRY = N_REQ * DEPTH;

  // set index as the interface specification gives it
  function automatic logic [SET_W-1:0] set_of(input logic [LINE_W-1:0] line);
    logic [SET_W-1:0] set;
    set = line[SET_W-1:0];
    for (int chunk = 1; chunk * SET_W < LINE_W; chunk++) begin
      for (int bit_index = 0; bit_index < SET_W; bit_index++) begin
        if (chunk * SET_W + bit_index < LINE_W) set[bit_index] ^= line[chunk*SET_W+bit_index];
      end
    end
    return set;
  endfunction

  // our own buffers: one queue a requester, arrival order between entries, credits held
  logic [N_ENTRY-1:0] model_valid;
  logic [LINE_W-1:0] model_line[N_ENTRY];
  logic [N_ENTRY-1:0] model_before[N_ENTRY];
  logic [N_ENTRY-1:0] model_released;
  logic [N_ENTRY-1:0] model_fresh;
  int model_head[N_REQ];
  int model_tail[N_REQ];
  int model_held[N_REQ];
  logic [N_REQ-1:0] model_left;
  logic model_accept_last;
  logic started;

  wire src_in_range = (int'(s_req_src) < N_REQ);
  wire [REQ_W-1:0] src = s_req_src[REQ_W-1:0];
  wire [LINE_W-1:0] accept_line = s_req_addr[`GHA_ADDR_W-1:`GHA_OFFSET_W];
  wire accept = s_req_valid && src_in_range && online[src] && !credit_grant[src] && !model_left[src] &&
      (model_held[src] + int'(s_req_crd_rtn[src]) > 0);
  wire [31:0] accept_entry = src * DEPTH + model_tail[src];
  wire issue = new_valid && new_grant;
  wire [31:0] issue_entry = new_src * DEPTH + model_head[new_src];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_valid <= '0;
      model_released <= '0;
      model_fresh <= '0;
      model_accept_last <= 1'b0;
      model_left <= '0;
      started <= 1'b0;
      for (int req = 0; req < N_REQ; req++) begin
        model_head[req] <= 0;
        model_tail[req] <= 0;
        model_held[req] <= 0;
      end
    end else begin
      started <= 1'b1;
      model_accept_last <= accept;
      // a requester stops sending once its DomainExit is taken, until it enters again
      for (int req = 0; req < N_REQ; req++) begin
        if (credit_grant[req]) begin
          model_left[req] <= 1'b0;
        end else if (accept && src == req && s_req_opcode == `GHA_REQ_DOMAIN_EXIT) begin
          model_left[req] <= 1'b1;
        end
      end
      for (int req = 0; req < N_REQ; req++) begin
        if (credit_grant[req]) begin
          model_held[req] <= 0;
        end else begin
          model_held[req] <= model_held[req] + int'(s_req_crd_rtn[req]) - int'(accept && src == req);
        end
        if (accept && src == req) model_tail[req] <= (model_tail[req] + 1) % DEPTH;
        if (issue && new_src == req) model_head[req] <= (model_head[req] + 1) % DEPTH;
      end

      // A same-line successor is held one more cycle after the issue, also when it arrives then.
      for (int entry = 0; entry < N_ENTRY; entry++) begin
        model_released[entry] <= issue && ((model_valid[entry] && model_before[entry][issue_entry] &&
            model_line[entry] == model_line[issue_entry]) ||
            (accept && accept_entry == entry && accept_line == model_line[issue_entry]));
      end

      // An arrival spends one cycle in P0, where it is only offered with every other buffer empty.
      for (int entry = 0; entry < N_ENTRY; entry++) begin
        model_fresh[entry] <= accept && accept_entry == entry;
      end

      if (issue) model_valid[issue_entry] <= 1'b0;
      if (accept) begin
        model_valid[accept_entry] <= 1'b1;
        model_line[accept_entry]  <= accept_line;
        for (int other = 0; other < N_ENTRY; other++) begin
          model_before[accept_entry][other] <= model_valid[other] && !(issue && issue_entry == other);
          model_before[other][accept_entry] <= 1'b0;
        end
      end
    end
  end

  // heads whose older same-line requests have issued and whose checks pass
  logic [N_REQ-1:0] head_open;
  always_comb begin
    for (int req = 0; req < N_REQ; req++) begin
      automatic int head = req * DEPTH + model_head[req];
      automatic logic [SET_W-1:0] set = set_of(model_line[head]);
      automatic logic busy = 1'b0;
      for (int stage = 0; stage < `GHA_SF_BANKS; stage++) begin
        if (pipe_set_valid[stage] && pipe_set[stage*SET_W+:SET_W] == set) busy = 1'b1;
      end
      head_open[req] = model_valid[head] && !model_released[head] && !busy &&
          !(model_fresh[head] && ((model_valid & ~(N_ENTRY'(1) << head)) != '0)) &&
          issue_bank_ok[set[`GHA_SF_BANK_W-1:0]] && trk_can_alloc[req];
      for (int other = 0; other < N_ENTRY; other++) begin
        if (model_valid[other] && model_before[head][other] && model_line[other] == model_line[head]) begin
          head_open[req] = 1'b0;
        end
      end
    end
  end

  a_ingress_offer :
  assert property (@(posedge clk) disable iff (!rst_n) (|head_open) |-> new_valid);

  a_ingress_accept_exact :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> evt_req_accept == model_accept_last);

endmodule

bind gha_ingress gha_ingress_offer_checker #(
    .N_REQ  (N_REQ),
    .SF_SETS(SF_SETS)
) u_offer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_valid(s_req_valid),
    .s_req_opcode(s_req_opcode),
    .s_req_src(s_req_src),
    .s_req_addr(s_req_addr),
    .s_req_crd_rtn(s_req_crd_rtn),
    .online(online),
    .credit_grant(credit_grant),
    .issue_bank_ok(issue_bank_ok),
    .pipe_set_valid(pipe_set_valid),
    .pipe_set(pipe_set),
    .trk_can_alloc(trk_can_alloc),
    .new_valid(new_valid),
    .new_grant(new_grant),
    .new_src(new_src),
    .evt_req_accept(evt_req_accept)
);

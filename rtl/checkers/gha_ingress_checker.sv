// Bound assertions for the request ingress
`include "gha_defs.vh"

module gha_ingress_checker #(
    parameter N_REQ = 16
) (
    input wire clk,
    input wire rst_n,
    input wire s_req_valid,
    input wire [`GHA_REQ_OP_W-1:0] s_req_opcode,
    input wire [`GHA_NODE_W-1:0] s_req_src,
    input wire s_req_stash_valid,
    input wire [`GHA_NODE_W-1:0] s_req_stash_tgt,
    input wire [N_REQ-1:0] s_req_crd_rtn,
    input wire sweep_done,
    input wire [N_REQ-1:0] online,
    input wire [N_REQ-1:0] credit_grant,
    input wire throttle_en,
    input wire [$clog2(N_REQ)-1:0] throttle_req,
    input wire [2:0] throttle_limit,
    input wire new_valid,
    input wire new_grant,
    input wire [$clog2(N_REQ)-1:0] new_src,
    input wire [`GHA_LINE_W-1:0] new_line,
    input wire new_stash,
    input wire [`GHA_NODE_W-1:0] new_stash_tgt,
    input wire err_valid,
    input wire [`GHA_ERRC_W-1:0] err_class,
    input wire accept,
    input wire [$clog2(N_REQ*`GHA_REQ_CREDITS)-1:0] accept_entry,
    input wire [`GHA_LINE_W-1:0] arrival_line,
    input wire issue,
    input wire [$clog2(N_REQ*`GHA_REQ_CREDITS)-1:0] issue_entry
);

  localparam REQ_W = $clog2(N_REQ);
  localparam DEPTH = `GHA_REQ_CREDITS;
  localparam N_ENTRY = N_REQ * DEPTH;
  localparam ENTRY_W = $clog2(N_ENTRY);

  // shadow of the buffers with our own arrival numbers
  reg [N_ENTRY-1:0] shadow_valid;
  reg [`GHA_LINE_W-1:0] shadow_line[0:N_ENTRY-1];
  reg [N_ENTRY-1:0] shadow_stash;
  reg [`GHA_NODE_W-1:0] shadow_stash_tgt[0:N_ENTRY-1];
  reg [31:0] shadow_order[0:N_ENTRY-1];
  reg [31:0] arrival_count;
  reg sweep_seen;

  // Credits with the requester and requests buffered, counted from the port. A credit pulse on the port
  // can be used by a request in the same cycle.
  integer held[0:N_REQ-1];
  integer buffered[0:N_REQ-1];
  reg [N_REQ-1:0] exited;
  reg [N_REQ-1:0] joined;

  wire [REQ_W-1:0] src = s_req_src[REQ_W-1:0];
  wire [31:0] src_wide = {{(32 - `GHA_NODE_W) {1'b0}}, s_req_src};
  wire src_in_range = (int'(src_wide) < N_REQ);
  wire [REQ_W-1:0] issue_src = issue_entry[ENTRY_W-1:$clog2(DEPTH)];

  // A StashOnce always carries a stash, a WriteUnique when stash_valid is set, and no other
  // request does.
  wire port_write_unique = (s_req_opcode == `GHA_REQ_WRITE_UNIQUE_FULL) ||
      (s_req_opcode == `GHA_REQ_WRITE_UNIQUE_PTL);
  wire port_stash = (s_req_opcode == `GHA_REQ_STASH_ONCE_SHARED) ||
      (s_req_opcode == `GHA_REQ_STASH_ONCE_UNIQUE) || (s_req_stash_valid && port_write_unique);

  integer req;
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= {N_ENTRY{1'b0}};
      arrival_count <= 32'd0;
      sweep_seen <= 1'b0;
      exited <= {N_REQ{1'b0}};
      joined <= {N_REQ{1'b0}};
      for (req = 0; req < N_REQ; req = req + 1) begin
        held[req] <= 0;
        buffered[req] <= 0;
      end
    end else begin
      sweep_seen <= sweep_seen || sweep_done;
      if (issue) begin
        shadow_valid[issue_entry] <= 1'b0;
      end
      if (accept) begin
        shadow_valid[accept_entry] <= 1'b1;
        shadow_line[accept_entry] <= arrival_line;
        shadow_stash[accept_entry] <= port_stash;
        shadow_stash_tgt[accept_entry] <= port_stash ? s_req_stash_tgt : {`GHA_NODE_W{1'b0}};
        shadow_order[accept_entry] <= arrival_count;
        arrival_count <= arrival_count + 32'd1;
      end
      for (req = 0; req < N_REQ; req = req + 1) begin
        if (credit_grant[req]) begin
          held[req]   <= 0;
          exited[req] <= 1'b0;
          joined[req] <= 1'b1;
        end else begin
          held[req] <= held[req] + (s_req_crd_rtn[req] ? 1 : 0) - ((accept && src == req[REQ_W-1:0]) ? 1 : 0);
          if (accept && src == req[REQ_W-1:0] && s_req_opcode == `GHA_REQ_DOMAIN_EXIT) begin
            exited[req] <= 1'b1;
          end
        end
        buffered[req] <= buffered[req] + ((accept && src == req[REQ_W-1:0]) ? 1 : 0) - ((issue && issue_src == req[REQ_W-1:0]) ? 1 : 0);
      end
    end
  end

  // an issued request has no older buffered request of its line
  reg overtakes;
  reg line_differs;
  integer entry;
  always @(*) begin
    overtakes = 1'b0;
    for (entry = 0; entry < N_ENTRY; entry = entry + 1) begin
      if (shadow_valid[entry] && (entry[ENTRY_W-1:0] != issue_entry) && (shadow_line[entry] == shadow_line[issue_entry]) &&
          (shadow_order[entry] < shadow_order[issue_entry])) begin
        overtakes = 1'b1;
      end
    end
    line_differs = (new_line != shadow_line[issue_entry]) || !shadow_valid[issue_entry];
  end

  grant_only_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) new_grant |-> new_valid);

  same_line_order :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !overtakes);

  issue_matches_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !line_differs && (issue_src == new_src));

  issue_carries_stash :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (new_stash == shadow_stash[issue_entry]) &&
          (new_stash_tgt == shadow_stash_tgt[issue_entry]));

  accept_only_online :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> src_in_range && online[src]);

  no_credit_before_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) (|s_req_crd_rtn) |-> sweep_seen);

  offline_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_req_valid && !(src_in_range && online[src]) |=> err_valid && (err_class == `GHA_ERRC_REQ_OFFLINE));

  // Credit limit of each requester, and whether it is owed a credit: in the domain and online
  // after the sweep, below its limit and given no credit in this cycle.
  reg [N_REQ-1:0] owed;
  integer limit;
  always @(*) begin
    for (req = 0; req < N_REQ; req = req + 1) begin
      limit = DEPTH;
      if (throttle_en && (throttle_req == req[REQ_W-1:0]) && (int'(throttle_limit) < DEPTH)) begin
        limit = int'(throttle_limit);
      end
      owed[req] = sweep_done && joined[req] && !exited[req] && online[req] && !credit_grant[req] &&
          !(accept && (src == req[REQ_W-1:0]) && (s_req_opcode == `GHA_REQ_DOMAIN_EXIT)) &&
          (held[req] + buffered[req] < limit) && !s_req_crd_rtn[req];
    end
  end

  genvar r;
  generate
    for (r = 0; r < N_REQ; r = r + 1) begin : g_req
      credit_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          held[r] + int'(s_req_crd_rtn[r]) + buffered[r] <= DEPTH && held[r] >= 0);

      no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) accept && (src == r) |-> buffered[r] < DEPTH);

      request_had_credit :
      assert property (@(posedge clk) disable iff (!rst_n)
          accept && (src == r) |-> held[r] + int'(s_req_crd_rtn[r]) > 0);

      no_return_after_exit :
      assert property (@(posedge clk) disable iff (!rst_n) exited[r] |-> !s_req_crd_rtn[r]);

      throttle_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_req_crd_rtn[r] && throttle_en && (throttle_req == r) |->
          held[r] + buffered[r] + 1 <= int'(throttle_limit));

      // A requester below its limit gets a credit in this cycle or the next, also once the limit
      // rises or the throttle is turned off.
      throttle_release :
      assert property (@(posedge clk) disable iff (!rst_n) owed[r] |=> !owed[r]);
    end
  endgenerate

endmodule

bind gha_ingress gha_ingress_checker #(
    .N_REQ(N_REQ)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_valid(s_req_valid),
    .s_req_opcode(s_req_opcode),
    .s_req_src(s_req_src),
    .s_req_stash_valid(s_req_stash_valid),
    .s_req_stash_tgt(s_req_stash_tgt),
    .s_req_crd_rtn(s_req_crd_rtn),
    .sweep_done(sweep_done),
    .online(online),
    .credit_grant(credit_grant),
    .throttle_en(throttle_en),
    .throttle_req(throttle_req),
    .throttle_limit(throttle_limit),
    .new_valid(new_valid),
    .new_grant(new_grant),
    .new_src(new_src),
    .new_line(new_line),
    .new_stash(new_stash),
    .new_stash_tgt(new_stash_tgt),
    .err_valid(err_valid),
    .err_class(err_class),
    .accept(accept),
    .accept_entry(accept_entry),
    .arrival_line(arrival_line),
    .issue(issue),
    .issue_entry(issue_entry)
);

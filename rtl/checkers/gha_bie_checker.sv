// Assertions of the back-invalidation engine
`include "gha_defs.vh"

module gha_bie_checker #(
    parameter N_REQ = 16
) (
    input wire clk,
    input wire rst_n,
    input wire rc_done_valid,
    input wire retry_push,
    input wire fill_full,
    input wire retry_full,
    input wire bi_valid,
    input wire bi_grant,
    input wire [`GHA_OP_TYPE_W-1:0] bi_type,
    input wire rc_avail,
    input wire retry_busy_reg,
    input wire sweep_done,
    input wire [N_REQ-1:0] dom_ack,
    input wire [N_REQ-1:0] dom_req,
    input wire [N_REQ-1:0] exit_done,
    input wire [N_REQ-1:0] credit_grant
);

  // queues never overflow
  property p_no_overflow(push, full);
    @(posedge clk) disable iff (!rst_n) push |-> !full;
  endproperty

  a_fill_queue :
  assert property (p_no_overflow(rc_done_valid, fill_full));
  a_retry_queue :
  assert property (p_no_overflow(retry_push, retry_full));

  // op source handshake
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bi_grant |-> bi_valid);
  a_bi_types :
  assert property (@(posedge clk) disable iff (!rst_n)
      bi_valid |-> (bi_type == `GHA_OP_FILL) || (bi_type == `GHA_OP_RETRY));
  a_retry_rc :
  assert property (@(posedge clk) disable iff (!rst_n)
      bi_valid && (bi_type == `GHA_OP_RETRY) |-> rc_avail && !retry_busy_reg);

  // domain entry: one credit pulse when dom_ack rises, never before the sweep;
  // dom_ack falls only at the end of an exit
  genvar r;
  generate
    for (r = 0; r < N_REQ; r = r + 1) begin : g_dom
      a_ack_stays :
      assert property (@(posedge clk) disable iff (!rst_n) dom_ack[r] && !exit_done[r] |=> dom_ack[r]);
      a_done_online :
      assert property (@(posedge clk) disable iff (!rst_n) exit_done[r] |-> dom_ack[r]);
      a_grant_rise :
      assert property (@(posedge clk) disable iff (!rst_n) credit_grant[r] |-> dom_ack[r] && !$past(
          dom_ack[r]
      ));
      a_rise_grant :
      assert property (@(posedge clk) disable iff (!rst_n) dom_ack[r] && !$past(
          dom_ack[r]
      ) |-> credit_grant[r]);
      a_after_sweep :
      assert property (@(posedge clk) disable iff (!rst_n) dom_ack[r] && !$past(
          dom_ack[r]
      ) |-> $past(
          sweep_done
      ) && $past(
          dom_req[r]
      ));
    end
  endgenerate

endmodule

bind gha_bie gha_bie_checker #(
    .N_REQ(N_REQ)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rc_done_valid(rc_done_valid),
    .retry_push(retry_push),
    .fill_full(fill_full),
    .retry_full(retry_full),
    .bi_valid(bi_valid),
    .bi_grant(bi_grant),
    .bi_type(bi_type),
    .rc_avail(rc_avail),
    .retry_busy_reg(retry_busy_reg),
    .sweep_done(sweep_done),
    .dom_ack(dom_ack),
    .dom_req(dom_req),
    .exit_done(exit_done),
    .credit_grant(credit_grant)
);

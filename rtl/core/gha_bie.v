// Back-invalidation op source and domain entry handshake
//
// Fills and retries each wait in a queue of tracker indices sized to the
// trackers, so neither can overflow. Only one retry is
// in the pipeline at a time, and it stays at the head of its queue until
// it has passed S5 without coming back, so waiting misses are served in
// age order. Domain entry returns the credits and raises dom_ack, and the
// end of an exit lowers it. After an exit, dom_req must be seen low before
// it can enter again.
`include "gha_defs.vh"

module gha_bie #(
    parameter N_REQ   = 16,
    parameter N_TRK   = 128,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,

    // from the tracker
    input wire rc_done_valid,
    input wire [$clog2(N_TRK)-1:0] rc_done_recall_trk,
    input wire [$clog2(N_TRK)-1:0] rc_done_miss_trk,
    input wire [`GHA_LINE_W-1:0] rc_done_line,
    input wire [$clog2(SF_SETS)-1:0] rc_done_set,
    input wire retry_valid,
    input wire [$clog2(N_TRK)-1:0] retry_trk,
    input wire [`GHA_LINE_W-1:0] retry_line,
    input wire [$clog2(SF_SETS)-1:0] retry_set,
    input wire rc_avail,

    // op source
    output wire bi_valid,
    output wire [`GHA_OP_TYPE_W-1:0] bi_type,
    output wire [$clog2(N_TRK)-1:0] bi_trk,
    output wire [$clog2(N_TRK)-1:0] bi_trk2,
    output wire [`GHA_LINE_W-1:0] bi_line,
    output wire [$clog2(SF_SETS)-1:0] bi_set,
    input wire bi_grant,

    // domain membership
    input wire sweep_done,
    input wire [N_REQ-1:0] dom_req,
    input wire [N_REQ-1:0] exit_done,
    output wire [N_REQ-1:0] dom_ack,
    output wire [N_REQ-1:0] online,
    output wire [N_REQ-1:0] credit_grant
);

  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam LINE_W = `GHA_LINE_W;
  localparam FILL_W = 2 * TRK_W + LINE_W + SET_W;
  localparam RETRY_W = TRK_W + LINE_W + SET_W;
  localparam CNT_W = $clog2(N_TRK + 1);

  // A retry granted at S1 reaches S5 four cycles later, and a new retry
  // report for it leaves the tracker two cycles after that.
  localparam [2:0] RETRY_SETTLE = 3'd6;

  // queues
  wire fill_empty;
  wire [FILL_W-1:0] fill_head;
  wire retry_empty;
  wire [RETRY_W-1:0] retry_head;
  // verilator lint_off UNUSEDSIGNAL
  // Fill levels are read by the bound checker only.
  wire fill_full;
  wire [CNT_W-1:0] fill_count;
  wire retry_full;
  wire [CNT_W-1:0] retry_count;
  // verilator lint_on UNUSEDSIGNAL

  reg retry_busy_reg;
  reg [2:0] retry_wait_reg;
  reg retry_back_reg;

  wire [TRK_W-1:0] retry_head_trk = retry_head[RETRY_W-1-:TRK_W];

  // A report for the retry in flight means it failed again: it keeps its
  // place at the head instead of joining the tail.
  wire retry_again = retry_valid && retry_busy_reg && (retry_trk == retry_head_trk);
  wire retry_push = retry_valid && !retry_again;
  wire retry_settled = retry_busy_reg && (retry_wait_reg == RETRY_SETTLE);
  wire retry_pop = retry_settled && !retry_back_reg && !retry_again;

  // source pick: fill ahead of retry
  wire pick_fill = !fill_empty;
  wire retry_ready = !retry_empty && !retry_busy_reg && rc_avail;
  wire pick_retry = fill_empty && retry_ready;

  gha_fifo #(
      .WIDTH(FILL_W),
      .DEPTH(N_TRK)
  ) u_fill_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(rc_done_valid),
      .push_data({rc_done_miss_trk, rc_done_recall_trk, rc_done_line, rc_done_set}),
      .pop(pick_fill && bi_grant),
      .pop_data(fill_head),
      .empty(fill_empty),
      .full(fill_full),
      .count(fill_count)
  );

  gha_fifo #(
      .WIDTH(RETRY_W),
      .DEPTH(N_TRK)
  ) u_retry_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(retry_push),
      .push_data({retry_trk, retry_line, retry_set}),
      .pop(retry_pop),
      .pop_data(retry_head),
      .empty(retry_empty),
      .full(retry_full),
      .count(retry_count)
  );

  // retry in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      retry_busy_reg <= 1'b0;
      retry_wait_reg <= 3'd0;
      retry_back_reg <= 1'b0;
    end else begin
      if (pick_retry && bi_grant) begin
        retry_busy_reg <= 1'b1;
        retry_wait_reg <= 3'd0;
        retry_back_reg <= 1'b0;
      end else if (retry_busy_reg) begin
        if (retry_again) begin
          retry_back_reg <= 1'b1;
        end
        if (retry_settled) begin
          retry_busy_reg <= 1'b0;
        end else begin
          retry_wait_reg <= retry_wait_reg + 3'd1;
        end
      end
    end
  end

  assign bi_valid = pick_fill || pick_retry;
  assign bi_type  = pick_fill ? `GHA_OP_FILL : `GHA_OP_RETRY;
  assign bi_trk   = pick_fill ? fill_head[FILL_W-1-:TRK_W] : retry_head_trk;
  assign bi_trk2  = pick_fill ? fill_head[FILL_W-1-TRK_W-:TRK_W] : {TRK_W{1'b0}};
  assign bi_line  = pick_fill ? fill_head[SET_W+:LINE_W] : retry_head[SET_W+:LINE_W];
  assign bi_set   = pick_fill ? fill_head[SET_W-1:0] : retry_head[SET_W-1:0];

  // domain entry and exit
  reg  [N_REQ-1:0] dom_ack_reg;
  reg  [N_REQ-1:0] credit_grant_reg;
  reg  [N_REQ-1:0] left_reg;
  wire [N_REQ-1:0] entering = dom_req & ~dom_ack_reg & ~left_reg & {N_REQ{sweep_done}};

  always @(posedge clk) begin
    if (!rst_n) begin
      dom_ack_reg <= {N_REQ{1'b0}};
      credit_grant_reg <= {N_REQ{1'b0}};
      left_reg <= {N_REQ{1'b0}};
    end else begin
      dom_ack_reg <= (dom_ack_reg | entering) & ~exit_done;
      credit_grant_reg <= entering;
      left_reg <= (left_reg & dom_req) | exit_done;
    end
  end

  assign dom_ack = dom_ack_reg;
  assign online = dom_ack_reg;
  assign credit_grant = credit_grant_reg;

endmodule

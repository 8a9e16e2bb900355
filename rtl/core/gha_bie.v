// Back-invalidation op source and domain entry handshake
//
// Fills and retries each wait in a queue of tracker indices sized to the
// trackers, so neither can overflow. The oldest of each queue sits in a head
// register with the line and set read from the tracker as it is loaded. Only
// one retry is in the pipeline at a time, and it stays at the head of its
// queue until it has passed S5 without coming back, so waiting misses are
// served in age order. Domain entry returns the credits and raises dom_ack,
// and the end of an exit lowers it. After an exit, dom_req must be seen low
// before it can enter again.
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
    input wire retry_valid,
    input wire [$clog2(N_TRK)-1:0] retry_trk,
    input wire rc_avail,

    // line and set of the queue heads, read from the tracker
    output wire [$clog2(N_TRK)-1:0] fill_look_trk,
    input wire [`GHA_LINE_W-1:0] fill_look_line,
    input wire [$clog2(SF_SETS)-1:0] fill_look_set,
    output wire [$clog2(N_TRK)-1:0] retry_look_trk,
    input wire [`GHA_LINE_W-1:0] retry_look_line,
    input wire [$clog2(SF_SETS)-1:0] retry_look_set,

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
  localparam FILL_W = 2 * TRK_W;
  localparam CNT_W = $clog2(N_TRK + 1);

  // A retry granted at S1 reaches S5 four cycles later, and a new retry
  // report for it leaves the tracker two cycles after that.
  localparam [2:0] RETRY_SETTLE = 3'd6;

  // heads
  reg fill_head_valid_reg;
  reg [TRK_W-1:0] fill_head_miss_reg;
  reg [TRK_W-1:0] fill_head_recall_reg;
  reg [LINE_W-1:0] fill_head_line_reg;
  reg [SET_W-1:0] fill_head_set_reg;
  reg retry_head_valid_reg;
  reg [TRK_W-1:0] retry_head_trk_reg;
  reg [LINE_W-1:0] retry_head_line_reg;
  reg [SET_W-1:0] retry_head_set_reg;

  // queues behind the heads
  wire fill_empty;
  wire [FILL_W-1:0] fill_queue_head;
  wire retry_empty;
  wire [TRK_W-1:0] retry_queue_head;
  // verilator lint_off UNUSEDSIGNAL
  // Fill levels are read by the bound checker only.
  wire fill_full;
  wire [CNT_W-1:0] fill_count;
  wire retry_full;
  // verilator lint_on UNUSEDSIGNAL

  reg retry_busy_reg;
  reg [2:0] retry_wait_reg;
  reg retry_back_reg;

  // A report for the retry in flight means it failed again: it keeps its
  // place at the head instead of joining the tail.
  wire [TRK_W-1:0] retry_head_trk = retry_head_trk_reg;
  wire retry_again = retry_valid && retry_busy_reg && (retry_trk == retry_head_trk);
  wire retry_push = retry_valid && !retry_again;
  wire retry_settled = retry_busy_reg && (retry_wait_reg == RETRY_SETTLE);
  wire retry_pop = retry_settled && !retry_back_reg && !retry_again;

  // source pick: fill ahead of retry
  wire pick_fill = fill_head_valid_reg;
  wire retry_ready = retry_head_valid_reg && !retry_busy_reg && rc_avail;
  wire pick_retry = !fill_head_valid_reg && retry_ready;

  // fill head: loaded from the queue, or from the tracker when the queue is empty
  wire fill_load = !fill_head_valid_reg || (pick_fill && bi_grant);
  wire fill_bypass = fill_load && fill_empty;
  wire [FILL_W-1:0] fill_next = fill_empty ? {rc_done_miss_trk, rc_done_recall_trk} : fill_queue_head;

  gha_fifo #(
      .WIDTH(FILL_W),
      .DEPTH(N_TRK)
  ) u_fill_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(rc_done_valid && !fill_bypass),
      .push_data({rc_done_miss_trk, rc_done_recall_trk}),
      .pop(fill_load),
      .pop_data(fill_queue_head),
      .empty(fill_empty),
      .full(fill_full),
      .count(fill_count)
  );

  assign fill_look_trk = fill_next[FILL_W-1-:TRK_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_head_valid_reg <= 1'b0;
    end else if (fill_load) begin
      fill_head_valid_reg <= !fill_empty || rc_done_valid;
    end
  end

  always @(posedge clk) begin
    if (fill_load) begin
      fill_head_miss_reg <= fill_next[FILL_W-1-:TRK_W];
      fill_head_recall_reg <= fill_next[TRK_W-1:0];
      fill_head_line_reg <= fill_look_line;
      fill_head_set_reg <= fill_look_set;
    end
  end

  // retry head, the same way
  wire retry_load = !retry_head_valid_reg || retry_pop;
  wire retry_bypass = retry_load && retry_empty;
  wire [TRK_W-1:0] retry_next = retry_empty ? retry_trk : retry_queue_head;

  // Retry queue. A report that joins it waits one cycle in a stage register and is written to the
  // store from there, so the report port drives neither the store nor a pointer. The staged
  // report already counts as the tail, and a pop that takes it straight from the stage still
  // moves both pointers. N_TRK is a power of two, so the pointers wrap on their own.
  reg retry_stage_valid_reg;
  reg [TRK_W-1:0] retry_stage_trk_reg;
  reg [TRK_W-1:0] retry_store_reg[0:N_TRK-1];
  reg [TRK_W:0] retry_rd_ptr_reg;
  reg [TRK_W:0] retry_wr_ptr_reg;

  wire retry_stored = (retry_rd_ptr_reg != retry_wr_ptr_reg);
  wire [TRK_W:0] retry_level = retry_wr_ptr_reg - retry_rd_ptr_reg
      + {{TRK_W{1'b0}}, retry_stage_valid_reg};

  assign retry_empty = !retry_stored && !retry_stage_valid_reg;
  assign retry_full = (retry_level == N_TRK[TRK_W:0]);
  assign retry_queue_head =
      retry_stored ? retry_store_reg[retry_rd_ptr_reg[TRK_W-1:0]] : retry_stage_trk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_stage_valid_reg <= 1'b0;
      retry_rd_ptr_reg <= {(TRK_W + 1) {1'b0}};
      retry_wr_ptr_reg <= {(TRK_W + 1) {1'b0}};
    end else begin
      retry_stage_valid_reg <= retry_push && !retry_bypass;
      if (retry_stage_valid_reg) begin
        retry_wr_ptr_reg <= retry_wr_ptr_reg + 1'b1;
      end
      if (retry_load && !retry_empty) begin
        retry_rd_ptr_reg <= retry_rd_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    retry_stage_trk_reg <= retry_trk;
    if (retry_stage_valid_reg) begin
      retry_store_reg[retry_wr_ptr_reg[TRK_W-1:0]] <= retry_stage_trk_reg;
    end
  end

  assign retry_look_trk = retry_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_head_valid_reg <= 1'b0;
    end else if (retry_load) begin
      retry_head_valid_reg <= !retry_empty || retry_push;
    end
  end

  always @(posedge clk) begin
    if (retry_load) begin
      retry_head_trk_reg  <= retry_next;
      retry_head_line_reg <= retry_look_line;
      retry_head_set_reg  <= retry_look_set;
    end
  end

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
  assign bi_trk   = pick_fill ? fill_head_miss_reg : retry_head_trk;
  assign bi_trk2  = pick_fill ? fill_head_recall_reg : {TRK_W{1'b0}};
  assign bi_line  = pick_fill ? fill_head_line_reg : retry_head_line_reg;
  assign bi_set   = pick_fill ? fill_head_set_reg : retry_head_set_reg;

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

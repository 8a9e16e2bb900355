// Domain exit walk
//
// Exits are served one at a time from a queue of requesters. For the requester at its head we
// issue one walk op a set, from set 0 on, and the decision starts a recall for every line that the
// op finds. A set with a second line to recall, or whose recall found no free tracker, goes to a
// small redo queue and is read again from the way where it stopped. We repeat the pass until one
// finds nothing while no row write has set the requester's bit, wait for the requester's own
// transactions and recalls to end, then stop snooping it and drain every transaction that was in
// progress before dom_ack may fall.
`include "gha_defs.vh"

module gha_bie_walk #(
    parameter N_REQ   = 16,
    parameter N_TRK   = 128,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,

    // DomainExit accepted on the request port
    input wire exit_accept,
    input wire [$clog2(N_REQ)-1:0] exit_src,

    // requester and tracker state
    input wire [N_REQ-1:0] req_pending,
    input wire [N_REQ-1:0] req_live,
    input wire [N_TRK-1:0] busy_live,

    // walk op source
    output wire walk_valid,
    output wire [$clog2(SF_SETS)-1:0] walk_set,
    output wire [$clog2(N_REQ)-1:0] walk_req,
    output wire [$clog2(SF_WAYS)-1:0] walk_cursor,
    input wire walk_grant,

    // walk op at S5
    input wire s5_walk,
    input wire [$clog2(SF_SETS)-1:0] s5_set,
    input wire s5_walk_found,
    input wire s5_walk_wild,
    input wire s5_walk_more,
    input wire [$clog2(SF_WAYS)-1:0] s5_walk_way,
    input wire rc_avail,

    // requester bits left set by this cycle's row write
    input wire [N_REQ-1:0] wr_bits,

    // exit state
    output wire [N_REQ-1:0] exiting,
    output wire [N_REQ-1:0] quiet,
    output wire [N_REQ-1:0] exit_release,
    output wire [N_REQ-1:0] exit_done
);

  localparam REQ_W = $clog2(N_REQ);
  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam REDO_W = SET_W + WAY_W;
  localparam REDO_DEPTH = 8;
  localparam FLIGHT_W = 3;
  localparam SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLE = 3'd4;
  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PASS = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_QUIET = 2'd3;

  reg [1:0] state_reg;
  reg [REQ_W-1:0] active_reg;
  reg [SET_W-1:0] set_next_reg;
  reg sets_done_reg;
  reg [FLIGHT_W-1:0] flight_reg;
  reg found_reg;
  reg mark_reg;
  reg drained_reg;
  reg [SETTLE_W-1:0] settle_reg;
  reg snap_first_reg;
  reg [N_TRK-1:0] snap_reg;
  reg [N_REQ-1:0] exiting_reg;
  reg [N_REQ-1:0] quiet_reg;
  reg [N_REQ-1:0] release_reg;

  // exit queue
  wire queue_empty;
  wire [REQ_W-1:0] queue_head;
  // verilator lint_off UNUSEDSIGNAL
  // One exit a requester at a time, so the queue cannot fill (the checker watches it).
  wire queue_full;
  wire [$clog2(N_REQ+1)-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL

  // redo queue
  wire redo_empty;
  wire [REDO_W-1:0] redo_head;
  // verilator lint_off UNUSEDSIGNAL
  // The checker watches the fill level.
  wire redo_full;
  wire [$clog2(REDO_DEPTH+1)-1:0] redo_count;
  // verilator lint_on UNUSEDSIGNAL

  // walk op source, redo first
  wire in_pass = (state_reg == ST_PASS);
  wire use_redo = !redo_empty;
  assign walk_valid = in_pass && (use_redo || !sets_done_reg);
  assign walk_set = use_redo ? redo_head[WAY_W+:SET_W] : set_next_reg;
  assign walk_cursor = use_redo ? redo_head[WAY_W-1:0] : {WAY_W{1'b0}};
  assign walk_req = active_reg;
  wire issue = walk_valid && walk_grant;

  // results at S5
  wire result_found = s5_walk && s5_walk_found;
  wire redo_push = result_found && (!rc_avail || s5_walk_more);
  wire [WAY_W-1:0] redo_way = rc_avail ? (s5_walk_way + {{(WAY_W - 1) {1'b0}}, 1'b1}) : s5_walk_way;
  wire line_found = result_found && !s5_walk_wild;

  gha_fifo #(
      .WIDTH(REDO_W),
      .DEPTH(REDO_DEPTH)
  ) u_redo_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(redo_push),
      .push_data({s5_set, redo_way}),
      .pop(issue && use_redo),
      .pop_data(redo_head),
      .empty(redo_empty),
      .full(redo_full),
      .count(redo_count)
  );

  // pass state
  wire mark_now = wr_bits[active_reg];
  wire active_idle = !req_live[active_reg] && !req_pending[active_reg];
  wire pass_over = in_pass && sets_done_reg && redo_empty && (flight_reg == {FLIGHT_W{1'b0}});
  wire pass_clean = !found_reg && !mark_reg && drained_reg;
  wire wait_state = (state_reg == ST_WAIT);
  wire quiet_state = (state_reg == ST_QUIET);
  // The first pass waits for the requester's buffered requests to issue, so that it can be the last.
  wire start = (state_reg == ST_IDLE) && !queue_empty && !req_pending[queue_head];
  wire restart = (pass_over && !pass_clean) || (wait_state && mark_reg);
  wire settled = wait_state && !mark_reg && (settle_reg == SETTLE);
  wire done = quiet_state && !snap_first_reg && (snap_reg == {N_TRK{1'b0}});
  wire [REQ_W-1:0] start_req = start ? queue_head : active_reg;
  wire [N_REQ-1:0] active_bit = {{(N_REQ - 1) {1'b0}}, 1'b1} << active_reg;

  gha_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(N_REQ)
  ) u_exit_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(exit_accept),
      .push_data(exit_src),
      .pop(done),
      .pop_data(queue_head),
      .empty(queue_empty),
      .full(queue_full),
      .count(queue_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      active_reg <= {REQ_W{1'b0}};
      set_next_reg <= {SET_W{1'b0}};
      sets_done_reg <= 1'b0;
      flight_reg <= {FLIGHT_W{1'b0}};
      found_reg <= 1'b0;
      mark_reg <= 1'b0;
      drained_reg <= 1'b0;
      settle_reg <= {SETTLE_W{1'b0}};
      snap_first_reg <= 1'b0;
      snap_reg <= {N_TRK{1'b0}};
    end else begin
      flight_reg <= flight_reg + {{(FLIGHT_W - 1) {1'b0}}, issue} - {{(FLIGHT_W - 1) {1'b0}}, s5_walk};

      // new pass
      if (start || restart) begin
        state_reg <= ST_PASS;
        active_reg <= start_req;
        set_next_reg <= {SET_W{1'b0}};
        sets_done_reg <= 1'b0;
        found_reg <= 1'b0;
        mark_reg <= mark_now && !start;
        drained_reg <= !req_pending[start_req];
      end else begin
        if (issue && !use_redo) begin
          set_next_reg <= set_next_reg + {{(SET_W - 1) {1'b0}}, 1'b1};
          if (set_next_reg == LAST_SET) begin
            sets_done_reg <= 1'b1;
          end
        end
        if (line_found) begin
          found_reg <= 1'b1;
        end
        if (mark_now) begin
          mark_reg <= 1'b1;
        end

        // clean pass: let the requester's own work end
        if (pass_over) begin
          state_reg <= ST_WAIT;
        end
        if (wait_state) begin
          settle_reg <= active_idle ? (settle_reg + {{(SETTLE_W - 1) {1'b0}}, (settle_reg != SETTLE)}) :
              {SETTLE_W{1'b0}};
        end else begin
          settle_reg <= {SETTLE_W{1'b0}};
        end

        // The snapshot is taken again one cycle into the quiet state, so that a recall allocated
        // by the last decision made with the requester still online is waited for.
        if (settled) begin
          state_reg <= ST_QUIET;
          snap_first_reg <= 1'b1;
        end
        if (quiet_state) begin
          snap_first_reg <= 1'b0;
          snap_reg <= snap_first_reg ? busy_live : (snap_reg & busy_live);
        end
        if (done) begin
          state_reg <= ST_IDLE;
        end
      end
    end
  end

  // per-requester exit state
  wire [N_REQ-1:0] accept_bit = exit_accept ? ({{(N_REQ - 1) {1'b0}}, 1'b1} << exit_src) : {N_REQ{1'b0}};
  wire [N_REQ-1:0] done_bit = done ? active_bit : {N_REQ{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      exiting_reg <= {N_REQ{1'b0}};
      quiet_reg <= {N_REQ{1'b0}};
      release_reg <= {N_REQ{1'b0}};
    end else begin
      exiting_reg <= (exiting_reg | accept_bit) & ~done_bit;
      quiet_reg <= (quiet_reg | (settled ? active_bit : {N_REQ{1'b0}})) & ~done_bit;
      release_reg <= (release_reg & ~accept_bit) | done_bit;
    end
  end

  assign exiting = exiting_reg;
  assign quiet = quiet_reg;
  assign exit_release = release_reg;
  assign exit_done = done_bit;

endmodule

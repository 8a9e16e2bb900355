// Formal harness for the close pick of gha_trk_chain
`default_nettype none
`include "gha_defs.vh"

module gha_trk_close_formal #(
    parameter N_TRK = 32,
    parameter SF_SETS = 16,
    parameter CHECK = 0,
    parameter READY_DELAY = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [N_TRK-1:0] ready,

    // victim recalls
    input wire rc_alloc,
    input wire [$clog2(N_TRK)-1:0] rc_trk,
    input wire rc_chain,
    input wire rc_line_bit
);

  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam LINE_W = `GHA_LINE_W;
  localparam WAIT_W = $clog2(N_TRK + 2);

  // what the run checks
  localparam PROOF = 0;
  localparam COVER = 1;
  localparam PLAIN = 2;

  wire [N_TRK-1:0] closing;
  wire free_valid;
  wire [TRK_W-1:0] free_trk;

  // Recalls are the only members, which is enough to chain one recall behind another and so
  // to meet a recall wake with a free wake. Requests, handoffs and wake grants are tied off.
  reg [N_TRK-1:0] busy_reg;
  reg [N_TRK-1:0] line_bit_reg;
  reg [N_TRK*LINE_W-1:0] line_flat;
  integer t;
  always @(*) begin
    for (t = 0; t < N_TRK; t = t + 1) line_flat[t*LINE_W+:LINE_W] = {{(LINE_W - 1) {1'b0}}, line_bit_reg[t]};
  end

  wire [LINE_W-1:0] rc_line = {{(LINE_W - 1) {1'b0}}, rc_line_bit};

  gha_trk_chain #(
      .N_TRK  (N_TRK),
      .SF_SETS(SF_SETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s2_valid(1'b0),
      .s2_type({`GHA_OP_TYPE_W{1'b0}}),
      .s2_line({LINE_W{1'b0}}),
      .new_trk({TRK_W{1'b0}}),
      .s3_chained(),
      .busy(busy_reg),
      .line_flat(line_flat),
      .set_flat({(N_TRK * SET_W) {1'b0}}),
      .rc_alloc(rc_alloc),
      .rc_trk(rc_trk),
      .rc_chain(rc_chain),
      .rc_line(rc_line),
      .rc_set({SET_W{1'b0}}),
      .ready(ready),
      .ack_exp({N_TRK{1'b0}}),
      .snp_pend({N_TRK{1'b0}}),
      .ack_pend({N_TRK{1'b0}}),
      .final_pend({N_TRK{1'b0}}),
      .hf_wait({N_TRK{1'b0}}),
      .snp_done_valid(1'b0),
      .snp_done_trk({TRK_W{1'b0}}),
      .ack_valid(1'b0),
      .ack_trk({TRK_W{1'b0}}),
      .resp_valid(1'b0),
      .resp_one_left({N_TRK{1'b0}}),
      .hf_set_free({N_TRK{1'b0}}),
      .pass_go(1'b0),
      .pass_from({TRK_W{1'b0}}),
      .pass_to({TRK_W{1'b0}}),
      .exec_started({N_TRK{1'b0}}),
      .pass_wait(),
      .has_next(),
      .next_flat(),
      .closing(closing),
      .free_valid(free_valid),
      .free_trk(free_trk),
      .inherit_valid(),
      .inherit_trk(),
      .inherit_from(),
      .hf_req_a(),
      .hf_req_a_trk(),
      .hf_req_b(),
      .hf_req_b_trk(),
      .hf_valid(),
      .hf_type(),
      .hf_trk(),
      .hf_trk2(),
      .hf_line(),
      .hf_set(),
      .hf_grant(1'b0),
      .hf_now(),
      .hf_queue_valid(),
      .hf_queue_set(),
      .wake_valid(),
      .wake_trk(),
      .wake_line(),
      .wake_set(),
      .wake_grant(1'b0),
      .first_live(),
      .evt_append(),
      .evt_handoff()
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // tracker model
  // A recall takes a tracker that holds nothing and keeps it to its free. A linked recall starts
  // when its wake is pushed, and only a started recall can be ready. Any other tracker stands for
  // a request, which is not modelled here, and may be ready at will.
  // READY_DELAY sets the cycles a tracker needs from its start to ready, which stand for the
  // wake op and the recall's own messages.
  localparam AGE_W = $clog2(READY_DELAY + 2);
  reg [N_TRK-1:0] begun_reg;
  reg [N_TRK*AGE_W-1:0] begun_age;
  always @(posedge clk) begin
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (!begun_reg[t]) begun_age[t*AGE_W+:AGE_W] <= 0;
      else if (begun_age[t*AGE_W+:AGE_W] < READY_DELAY) begun_age[t*AGE_W+:AGE_W] <= begun_age[t*AGE_W+:AGE_W] + 1'b1;

      if (!rst_n || (free_valid && free_trk == t)) begin
        busy_reg[t]  <= 1'b0;
        begun_reg[t] <= 1'b0;
      end else begin
        if (rc_alloc && rc_trk == t) begin
          busy_reg[t] <= 1'b1;
          begun_reg[t] <= !rc_chain;
          line_bit_reg[t] <= rc_line_bit;
        end
        if (dut.wake_push && dut.wake_push_trk == t) begin
          begun_reg[t] <= 1'b1;
        end
      end
    end
  end

  // An unlinked recall is made only when no tracker holds its line.
  reg rc_line_busy;
  always @(*) begin
    rc_line_busy = 1'b0;
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (busy_reg[t] && line_bit_reg[t] == rc_line_bit) rc_line_busy = 1'b1;
    end
  end

  // A closing tracker is not ready, and a ready one stays ready until it closes.
  reg [N_TRK-1:0] ready_last;
  always @(posedge clk) ready_last <= ready & ~closing;

  always @(*) begin
    if (!started) assume (!rst_n);
    if (rc_alloc) assume (!busy_reg[rc_trk] && !ready[rc_trk] && !closing[rc_trk] && (rc_chain || !rc_line_busy));
    for (t = 0; t < N_TRK; t = t + 1) begin
      assume (!ready[t] || !closing[t]);
      assume (!ready[t] || !busy_reg[t] || (begun_reg[t] && begun_age[t*AGE_W+:AGE_W] >= READY_DELAY));
      if (started && rst_n) assume (!ready_last[t] || ready[t] || closing[t]);
    end
  end

  // A held recall wake stops the close pick. We count the cycles that a ready tracker waits
  // without such a stop, and separately every cycle that it waits.
  wire close_stop = dut.link_held_any;
  reg [N_TRK*WAIT_W-1:0] wait_count;
  reg [N_TRK*WAIT_W-1:0] wait_all;
  always @(posedge clk) begin
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (!rst_n || !ready[t] || closing[t]) begin
        wait_count[t*WAIT_W+:WAIT_W] <= 0;
        wait_all[t*WAIT_W+:WAIT_W]   <= 0;
      end else begin
        if (!close_stop && wait_count[t*WAIT_W+:WAIT_W] != {WAIT_W{1'b1}})
          wait_count[t*WAIT_W+:WAIT_W] <= wait_count[t*WAIT_W+:WAIT_W] + 1'b1;
        if (wait_all[t*WAIT_W+:WAIT_W] != {WAIT_W{1'b1}})
          wait_all[t*WAIT_W+:WAIT_W] <= wait_all[t*WAIT_W+:WAIT_W] + 1'b1;
      end
    end
  end

  // The pick takes the lowest ready entry from a pointer up, and the mask above the last pick
  // holds that pointer. Every cycle that a ready tracker waits without a stop, the pointer moves
  // towards it, so its wait and its distance from the pointer add up to at most N_TRK - 1.
  reg link_fail;
  reg close_late;
  reg close_late_all;
  reg [TRK_W-1:0] close_ptr;
  reg [TRK_W-1:0] distance;
  integer entry;
  always @(*) begin
    link_fail = 1'b0;
    close_late = 1'b0;
    close_late_all = 1'b0;
    close_ptr = 0;
    for (entry = 0; entry < N_TRK; entry = entry + 1) begin
      if (entry < N_TRK - 1 && dut.close_above_reg[entry] && !dut.close_above_reg[entry+1]) link_fail = 1'b1;
      if (!dut.close_above_reg[entry]) close_ptr = entry[TRK_W-1:0] + 1'b1;
    end

    // A tracker closes for exactly the two cycles from its pick to its free.
    if (dut.close_valid_reg && free_valid && dut.close_trk_reg == free_trk) link_fail = 1'b1;
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (closing[t] != ((dut.close_valid_reg && dut.close_trk_reg == t) || (free_valid && free_trk == t)))
        link_fail = 1'b1;
    end

    // N_TRK is a power of two, so the distance wraps by itself.
    for (t = 0; t < N_TRK; t = t + 1) begin
      distance = t[TRK_W-1:0] - close_ptr;
      if (!closing[t] && {1'b0, wait_count[t*WAIT_W+:WAIT_W]} + distance > N_TRK - 1) link_fail = 1'b1;
      if (wait_count[t*WAIT_W+:WAIT_W] > N_TRK) close_late = 1'b1;
      if (wait_all[t*WAIT_W+:WAIT_W] > N_TRK) close_late_all = 1'b1;
    end
  end

  a_link :
  assert property (@(posedge clk) !rst_n || !started || CHECK != PROOF || !link_fail);

  // a ready tracker is closing within N_TRK cycles without a held recall wake
  a_close_bound :
  assert property (@(posedge clk) !rst_n || !started || CHECK != PROOF || !close_late);

  // held recall wake, and a ready tracker kept from closing by it
  c_held :
  cover property (@(posedge clk) rst_n && CHECK == COVER && dut.link_held_reg != 0);
  c_held_stop :
  cover property (@(posedge clk) rst_n && CHECK == COVER && close_stop && dut.lowest_valid);

  // every cycle counted, stops included
  a_close_bound_all :
  assert property (@(posedge clk) !rst_n || !started || CHECK != PLAIN || !close_late_all);

endmodule

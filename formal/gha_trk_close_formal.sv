// Formal harness for the close pick of gha_trk_chain
`default_nettype none
`include "gha_defs.vh"

module gha_trk_close_formal #(
    parameter N_TRK   = 32,
    parameter SF_SETS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire [N_TRK-1:0] ready
);

  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam LINE_W = `GHA_LINE_W;
  localparam WAIT_W = $clog2(N_TRK + 2);

  wire [N_TRK-1:0] closing;
  wire free_valid;
  wire [TRK_W-1:0] free_trk;

  // Besides ready and reset, the close pick sees only the recall wakes held back from the wake
  // queue, which stop the closes. No recall is made here, so none is held, and the other inputs
  // are tied off.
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
      .busy({N_TRK{1'b0}}),
      .line_flat({(N_TRK * LINE_W) {1'b0}}),
      .set_flat({(N_TRK * SET_W) {1'b0}}),
      .rc_alloc(1'b0),
      .rc_trk({TRK_W{1'b0}}),
      .rc_chain(1'b0),
      .rc_line({LINE_W{1'b0}}),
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

  // A closing tracker is not ready, and a ready one stays ready until it closes.
  reg [N_TRK-1:0] ready_last;
  always @(posedge clk) ready_last <= ready & ~closing;

  integer t;
  always @(*) begin
    if (!started) assume (!rst_n);
    for (t = 0; t < N_TRK; t = t + 1) begin
      assume (!ready[t] || !closing[t]);
      if (started && rst_n) assume (!ready_last[t] || ready[t] || closing[t]);
    end
  end

  // cycles a tracker has been ready without closing
  reg [N_TRK*WAIT_W-1:0] wait_count;
  always @(posedge clk) begin
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (!rst_n || !ready[t] || closing[t]) wait_count[t*WAIT_W+:WAIT_W] <= 0;
      else if (wait_count[t*WAIT_W+:WAIT_W] != {WAIT_W{1'b1}})
        wait_count[t*WAIT_W+:WAIT_W] <= wait_count[t*WAIT_W+:WAIT_W] + 1'b1;
    end
  end

  // The pick takes the lowest ready entry from a pointer up, and the mask above the last pick
  // holds that pointer. Every cycle that a ready tracker waits, the pointer moves towards it, so
  // its wait and its distance from the pointer add up to at most N_TRK - 1.
  reg link_fail;
  reg close_late;
  reg [TRK_W-1:0] close_ptr;
  reg [TRK_W-1:0] distance;
  integer entry;
  always @(*) begin
    link_fail  = 1'b0;
    close_late = 1'b0;
    close_ptr  = 0;
    for (entry = 0; entry < N_TRK; entry = entry + 1) begin
      if (entry < N_TRK - 1 && dut.close_above_reg[entry] && !dut.close_above_reg[entry+1]) link_fail = 1'b1;
      if (!dut.close_above_reg[entry]) close_ptr = entry[TRK_W-1:0] + 1'b1;
    end

    if (dut.link_held_reg != 0 || dut.link_wake_reg) link_fail = 1'b1;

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
    end
  end

  a_link :
  assert property (@(posedge clk) !rst_n || !started || !link_fail);

  // a ready tracker is closing within N_TRK cycles
  a_close_bound :
  assert property (@(posedge clk) !rst_n || !started || !close_late);

endmodule

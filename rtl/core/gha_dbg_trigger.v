// Debug comparators and trigger engine
//
// The comparators register their matches from the lanes, so the engine handles the sample of
// cycle t in cycle t + 4. The engine works out its branch for all four values of the two counter
// hits and picks one with the real hits at the end, which keeps the 32-bit compares off the path
// through the branch conditions.
`include "gha_defs.vh"

module gha_dbg_trigger (
    input wire clk,
    input wire rst_n,

    // sample in cycle t + 3
    input wire [`GHA_DBG_LANES*`GHA_DBG_LANE_W-1:0] lanes,
    input wire [1:0] lane_events,

    // comparator settings
    input wire [`GHA_DBG_CMPS*`GHA_LINE_W-1:0] cmp_line,
    input wire [`GHA_DBG_CMPS*`GHA_LINE_W-1:0] cmp_line_mask,
    input wire [`GHA_DBG_CMPS*`GHA_LANE_OPCODE_W-1:0] cmp_opcode,
    input wire [`GHA_DBG_CMPS*`GHA_LANE_OPCODE_W-1:0] cmp_opcode_mask,
    input wire [`GHA_DBG_CMPS*`GHA_NODE_W-1:0] cmp_node,
    input wire [`GHA_DBG_CMPS*`GHA_NODE_W-1:0] cmp_node_mask,
    input wire [`GHA_DBG_CMPS*2-1:0] cmp_lane,

    // engine settings
    input wire arm,
    input wire [`GHA_DBG_STATES*`GHA_DBG_BRANCHES*32-1:0] branches,
    input wire [1:0] cnt_mode,
    input wire [2*3-1:0] cnt_input,
    input wire [2*`GHA_DBG_CNT_W-1:0] cnt_compare,
    input wire clear_triggered,
    input wire clear_failed,

    // sample results in cycle t + 4
    output wire [`GHA_DBG_CMPS-1:0] sample_match,
    output wire [1:0] sample_events,
    output wire [1:0] sample_hits,
    output wire [`GHA_DBG_STATE_W-1:0] sample_state,
    output wire sample_trigger,

    // status
    output wire [`GHA_DBG_STATE_W-1:0] state,
    output wire [2*`GHA_DBG_CNT_W-1:0] cnt_value,
    output wire triggered,
    output wire failed,
    output wire int_trigger,
    output wire int_fail
);

  localparam LANE_W = `GHA_DBG_LANE_W;
  localparam CMPS = `GHA_DBG_CMPS;
  localparam LINE_W = `GHA_LINE_W;
  localparam OPC_W = `GHA_LANE_OPCODE_W;
  localparam NODE_W = `GHA_NODE_W;
  localparam STATE_W = `GHA_DBG_STATE_W;
  localparam BRANCHES = `GHA_DBG_BRANCHES;
  localparam INPUTS = `GHA_DBG_INPUTS;
  localparam CNT_W = `GHA_DBG_CNT_W;
  localparam ARM_DELAY = 4;

  // lane header
  localparam VALID_LSB = 0;
  localparam OPCODE_LSB = 1;
  localparam NODE_LSB = 5;
  localparam LINE_LSB = 16;

  // branch fields
  localparam BR_MASK = 0;
  localparam BR_INVERT = 8;
  localparam BR_NEXT = 16;
  localparam BR_CNT_RST = 19;
  localparam BR_CNT_EN = 21;
  localparam BR_TRIGGER = 23;
  localparam BR_FAIL = 24;
  localparam BR_EN = 31;

  // comparators
  reg [CMPS-1:0] match_reg;
  reg [1:0] events_reg;
  wire [CMPS-1:0] match_next;

  genvar m;
  generate
    for (m = 0; m < CMPS; m = m + 1) begin : g_cmp
      wire [1:0] lane = cmp_lane[m*2+:2];
      wire sample_valid = lanes[lane*LANE_W+VALID_LSB];
      wire [OPC_W-1:0] sample_opcode = lanes[lane*LANE_W+OPCODE_LSB+:OPC_W];
      wire [NODE_W-1:0] sample_node = lanes[lane*LANE_W+NODE_LSB+:NODE_W];
      wire [LINE_W-1:0] sample_line = lanes[lane*LANE_W+LINE_LSB+:LINE_W];

      assign match_next[m] = sample_valid &&
          ~|((sample_line ^ cmp_line[m*LINE_W+:LINE_W]) & cmp_line_mask[m*LINE_W+:LINE_W]) &&
          ~|((sample_opcode ^ cmp_opcode[m*OPC_W+:OPC_W]) & cmp_opcode_mask[m*OPC_W+:OPC_W]) &&
          ~|((sample_node ^ cmp_node[m*NODE_W+:NODE_W]) & cmp_node_mask[m*NODE_W+:NODE_W]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      match_reg  <= {CMPS{1'b0}};
      events_reg <= 2'b00;
    end else begin
      match_reg  <= match_next;
      events_reg <= lane_events;
    end
  end

  // ARM reaches the engine with the first sample taken after the write
  reg [ARM_DELAY-1:0] arm_pipe;

  always @(posedge clk) begin
    if (!rst_n) begin
      arm_pipe <= {ARM_DELAY{1'b0}};
    end else begin
      arm_pipe <= {arm_pipe[ARM_DELAY-2:0], arm};
    end
  end

  wire armed = arm_pipe[ARM_DELAY-1];

  // engine state and counters
  reg [STATE_W-1:0] state_reg;
  reg [CNT_W-1:0] cnt_reg[0:1];
  reg triggered_reg;
  reg failed_reg;
  reg int_trigger_reg;
  reg int_fail_reg;

  wire [1:0] hits;
  wire [CNT_W-1:0] cnt_step[0:1];

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_counter
      assign hits[c] = (cnt_reg[c] >= cnt_compare[c*CNT_W+:CNT_W]);
      assign cnt_step[c] = (&cnt_reg[c]) ? cnt_reg[c] : cnt_reg[c] + 1'b1;
      assign cnt_value[c*CNT_W+:CNT_W] = cnt_reg[c];
    end
  endgenerate

  // branch outcome for every value of the hits
  reg [31:0] branch;
  reg [INPUTS-1:0] inputs;
  reg [3:0] take;
  reg [STATE_W-1:0] next_state[0:3];
  reg [1:0] cnt_clear[0:3];
  reg [1:0] cnt_count[0:3];
  reg [3:0] act_trigger;
  reg [3:0] act_fail;
  reg [1:0] branch_en;
  integer h;
  integer b;
  integer n;

  always @* begin
    branch = 32'd0;
    inputs = {INPUTS{1'b0}};
    branch_en = 2'b00;
    for (h = 0; h < 4; h = h + 1) begin
      inputs = {events_reg, h[1:0], match_reg};
      take[h] = 1'b0;
      next_state[h] = state_reg;
      cnt_clear[h] = 2'b00;
      branch_en = 2'b00;
      act_trigger[h] = 1'b0;
      act_fail[h] = 1'b0;

      // walk up to branch 0, which has priority
      for (b = BRANCHES - 1; b >= 0; b = b - 1) begin
        branch = branches[(state_reg*BRANCHES+b)*32+:32];
        if (branch[BR_EN] && &(~branch[BR_MASK+:INPUTS] |
                               (inputs ^ branch[BR_INVERT+:INPUTS]))) begin
          take[h] = 1'b1;
          next_state[h] = branch[BR_NEXT+:STATE_W];
          cnt_clear[h] = branch[BR_CNT_RST+:2];
          branch_en = branch[BR_CNT_EN+:2];
          act_trigger[h] = branch[BR_TRIGGER];
          act_fail[h] = branch[BR_FAIL];
        end
      end

      for (n = 0; n < 2; n = n + 1) begin
        cnt_count[h][n] = branch_en[n] && !cnt_clear[h][n] &&
            (!cnt_mode[n] || inputs[cnt_input[n*3+:3]]);
      end
    end
  end

  wire fire_trigger = armed && take[hits] && act_trigger[hits];
  wire fire_fail = armed && take[hits] && act_fail[hits];
  integer r;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= {STATE_W{1'b0}};
      cnt_reg[0] <= {CNT_W{1'b0}};
      cnt_reg[1] <= {CNT_W{1'b0}};
    end else if (!armed) begin
      state_reg <= {STATE_W{1'b0}};
      cnt_reg[0] <= {CNT_W{1'b0}};
      cnt_reg[1] <= {CNT_W{1'b0}};
    end else if (take[hits]) begin
      state_reg <= next_state[hits];
      for (r = 0; r < 2; r = r + 1) begin
        if (cnt_clear[hits][r]) begin
          cnt_reg[r] <= {CNT_W{1'b0}};
        end else if (cnt_count[hits][r]) begin
          cnt_reg[r] <= cnt_step[r];
        end
      end
    end
  end

  // sticky flags and interrupt pulses, an action beats a clear in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      triggered_reg <= 1'b0;
      failed_reg <= 1'b0;
      int_trigger_reg <= 1'b0;
      int_fail_reg <= 1'b0;
    end else begin
      triggered_reg <= fire_trigger || (triggered_reg && !clear_triggered);
      failed_reg <= fire_fail || (failed_reg && !clear_failed);
      int_trigger_reg <= fire_trigger;
      int_fail_reg <= fire_fail;
    end
  end

  assign sample_match = match_reg;
  assign sample_events = events_reg;
  assign sample_hits = hits;
  assign sample_state = state_reg;
  assign sample_trigger = fire_trigger;

  assign state = state_reg;
  assign triggered = triggered_reg;
  assign failed = failed_reg;
  assign int_trigger = int_trigger_reg;
  assign int_fail = int_fail_reg;

endmodule

// Debug trace buffer
//
// Entries are built in cycle t + 4 from the lane chosen for the trace and the engine's view of
// the sample, and stored in cycle t + 5 into a single-port RAM of 2,048 x 128 bits. START and STOP
// travel down a short pipeline so that they meet the sample of the cycle they apply to, which
// makes the capture end, for any reason, exactly six cycles after the cycle of its last sample.
// The read window shares the RAM port, so it is only loaded while no capture runs.
`include "gha_defs.vh"

module gha_dbg_trace (
    input wire clk,
    input wire rst_n,

    // sample in cycle t + 3
    input wire [`GHA_DBG_LANES*`GHA_DBG_LANE_W-1:0] lanes,

    // engine view of the sample in cycle t + 4
    input wire [`GHA_DBG_CMPS-1:0] sample_match,
    input wire [1:0] sample_events,
    input wire [1:0] sample_hits,
    input wire [`GHA_DBG_STATE_W-1:0] sample_state,
    input wire sample_trigger,

    // settings and commands
    input wire mode_circular,
    input wire [1:0] trace_lane,
    input wire [`GHA_DBG_LANES-1:0] qual,
    input wire [`GHA_DBG_TRACE_PTR_W-1:0] post_count,
    input wire cmd_start,
    input wire cmd_stop,
    input wire rd_ptr_write,
    input wire [`GHA_DBG_TRACE_PTR_W-1:0] rd_ptr_data,
    input wire rd_advance,

    // status and read window
    output wire running,
    output wire done,
    output wire triggered,
    output wire wrapped,
    output wire [`GHA_DBG_TRACE_PTR_W-1:0] wr_ptr,
    output wire [`GHA_DBG_TRACE_PTR_W-1:0] rd_ptr,
    output wire [`GHA_DBG_TRACE_W-1:0] window,
    output wire int_done
);

  localparam LANES = `GHA_DBG_LANES;
  localparam LANE_W = `GHA_DBG_LANE_W;
  localparam CMPS = `GHA_DBG_CMPS;
  localparam STATE_W = `GHA_DBG_STATE_W;
  localparam DEPTH = `GHA_DBG_TRACE_DEPTH;
  localparam PTR_W = `GHA_DBG_TRACE_PTR_W;
  localparam ENTRY_W = `GHA_DBG_TRACE_W;
  localparam TIME_W = 32;
  localparam USED_W = LANE_W + TIME_W + STATE_W + 1 + CMPS + 2 + 2;
  localparam TRIGGER_BIT = LANE_W + TIME_W + STATE_W;
  localparam CMD_DELAY = 5;
  localparam [PTR_W-1:0] LAST_ENTRY = {PTR_W{1'b1}};

  // The stamp runs four cycles behind the cycle number, so that it holds the sample's own cycle
  // when the entry is built.
  localparam [TIME_W-1:0] STAMP_RESET = 32'hFFFF_FFFC;

  reg [TIME_W-1:0] stamp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stamp_reg <= STAMP_RESET;
    end else begin
      stamp_reg <= stamp_reg + 1'b1;
    end
  end

  // trace lane and qualifier inputs, cycle t + 4
  reg [LANE_W-1:0] lane_reg;
  reg [LANES-1:0] lane_valid_reg;
  integer k;

  always @(posedge clk) begin
    lane_reg <= lanes[trace_lane*LANE_W+:LANE_W];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_reg <= {LANES{1'b0}};
    end else begin
      for (k = 0; k < LANES; k = k + 1) begin
        lane_valid_reg[k] <= lanes[k*LANE_W+`GHA_LANE_VALID];
      end
    end
  end

  // entry, cycle t + 5, less the trigger bit that the store fills in
  reg [TRIGGER_BIT-1:0] entry_low_reg;
  reg [USED_W-TRIGGER_BIT-2:0] entry_high_reg;
  reg entry_trigger_reg;
  reg entry_qual_reg;

  always @(posedge clk) begin
    entry_low_reg  <= {sample_state, stamp_reg, lane_reg};
    entry_high_reg <= {sample_events, sample_hits, sample_match};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_trigger_reg <= 1'b0;
      entry_qual_reg <= 1'b0;
    end else begin
      entry_trigger_reg <= sample_trigger;
      entry_qual_reg <= (qual == {LANES{1'b0}}) || |(qual & lane_valid_reg);
    end
  end

  // capture control
  reg running_reg;
  reg open_reg;
  reg done_reg;
  reg triggered_reg;
  reg wrapped_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] post_left_reg;
  reg [CMD_DELAY-1:0] start_pipe;
  reg [CMD_DELAY-1:0] stop_pipe;
  reg int_done_reg;

  wire stop_only = cmd_stop && !cmd_start;
  wire capture_trigger = open_reg && entry_trigger_reg && !triggered_reg;
  wire store = open_reg && (entry_qual_reg || capture_trigger);
  wire at_last_entry = (wr_ptr_reg == LAST_ENTRY);
  wire end_full = store && !mode_circular && at_last_entry;
  wire end_post = store && mode_circular &&
      ((capture_trigger && (post_count == {PTR_W{1'b0}})) ||
       (triggered_reg && !capture_trigger && (post_left_reg == {{(PTR_W - 1) {1'b0}}, 1'b1})));
  wire end_stop = open_reg && stop_pipe[CMD_DELAY-1];
  wire close = end_full || end_post || end_stop;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      open_reg <= 1'b0;
      done_reg <= 1'b0;
      triggered_reg <= 1'b0;
      wrapped_reg <= 1'b0;
      wr_ptr_reg <= {PTR_W{1'b0}};
      post_left_reg <= {PTR_W{1'b0}};
      start_pipe <= {CMD_DELAY{1'b0}};
      stop_pipe <= {CMD_DELAY{1'b0}};
      int_done_reg <= 1'b0;
    end else if (cmd_start) begin
      running_reg <= 1'b1;
      open_reg <= 1'b0;
      done_reg <= 1'b0;
      triggered_reg <= 1'b0;
      wrapped_reg <= 1'b0;
      wr_ptr_reg <= {PTR_W{1'b0}};
      post_left_reg <= {PTR_W{1'b0}};
      start_pipe <= {{(CMD_DELAY - 1) {1'b0}}, 1'b1};
      stop_pipe <= {CMD_DELAY{1'b0}};
      int_done_reg <= 1'b0;
    end else begin
      start_pipe <= {start_pipe[CMD_DELAY-2:0], 1'b0};
      stop_pipe <= {stop_pipe[CMD_DELAY-2:0], stop_only && running_reg};
      int_done_reg <= close;

      if (start_pipe[CMD_DELAY-1]) begin
        open_reg <= 1'b1;
      end

      if (store) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
        if (at_last_entry) begin
          wrapped_reg <= 1'b1;
        end
        if (capture_trigger) begin
          triggered_reg <= 1'b1;
          post_left_reg <= post_count;
        end else if (triggered_reg && (post_left_reg != {PTR_W{1'b0}})) begin
          post_left_reg <= post_left_reg - 1'b1;
        end
      end

      if (close) begin
        running_reg <= 1'b0;
        open_reg <= 1'b0;
        done_reg <= 1'b1;
      end
    end
  end

  // read window
  reg [PTR_W-1:0] rd_ptr_reg;
  reg load_reg;
  reg loaded_reg;
  reg bypass_valid_reg;
  reg [USED_W-1:0] bypass_reg;

  wire ptr_write = rd_ptr_write && !running_reg;
  wire ptr_advance = rd_advance && !running_reg;
  wire [ENTRY_W-1:0] entry_data = {
    {(ENTRY_W - USED_W) {1'b0}},
    entry_high_reg,
    capture_trigger,
    entry_low_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      load_reg <= 1'b0;
      loaded_reg <= 1'b0;
      bypass_valid_reg <= 1'b0;
    end else begin
      if (ptr_write) begin
        rd_ptr_reg <= rd_ptr_data;
      end else if (ptr_advance) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      load_reg <= ptr_write || ptr_advance;

      // A store to the shown entry leaves the RAM's read port as it was, so the window takes
      // the entry from the store instead.
      if (store && (wr_ptr_reg == rd_ptr_reg)) begin
        bypass_valid_reg <= 1'b1;
        loaded_reg <= 1'b1;
      end else if (load_reg) begin
        bypass_valid_reg <= 1'b0;
        loaded_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (store && (wr_ptr_reg == rd_ptr_reg)) begin
      bypass_reg <= entry_data[USED_W-1:0];
    end
  end

  // trace RAM, a store wins the port
  wire [ENTRY_W-1:0] ram_rdata;
  wire ram_ce = store || load_reg;
  wire [PTR_W-1:0] ram_addr = store ? wr_ptr_reg : rd_ptr_reg;

  gha_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (store),
      .addr (ram_addr),
      .wdata(entry_data),
      .rdata(ram_rdata)
  );

  reg [ENTRY_W-1:0] window_data;

  always @* begin
    window_data = {ENTRY_W{1'b0}};
    if (!running_reg && loaded_reg) begin
      if (bypass_valid_reg) begin
        window_data[USED_W-1:0] = bypass_reg;
      end else begin
        window_data = ram_rdata;
      end
    end
  end

  assign running = running_reg;
  assign done = done_reg;
  assign triggered = triggered_reg;
  assign wrapped = wrapped_reg;
  assign wr_ptr = wr_ptr_reg;
  assign rd_ptr = rd_ptr_reg;
  assign window = window_data;
  assign int_done = int_done_reg;

endmodule

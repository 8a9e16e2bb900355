// Event counters and queue high-water marks
//
// Sixteen 48-bit counters each add the event chosen by their select. The chosen event is
// registered, so the counter adds only a bit that comes from a flop, and the shown value adds that
// registered bit back in, so a read sees every event up to the cycle before it. Each counter is
// split into a low and a high half with the carry between them held for one cycle. We keep each
// half's successor in flops beside it, so the shown value is a choice between registers and never
// a wrapped low half with a stale high half.
`include "gha_defs.vh"

module gha_evc #(
    parameter N_TRK = 128,
    parameter N_RD  = 96,
    parameter LOW_W = 24
) (
    input wire clk,
    input wire rst_n,

    // events and counter control
    input wire [`GHA_EVT_NUM-1:0] events,
    input wire [16*`GHA_EVT_W-1:0] evc_sel,
    input wire evc_freeze,
    input wire evc_clear,
    output wire [16*48-1:0] evc_values,

    // queue levels
    input wire [$clog2(N_TRK):0] occupancy,
    input wire [$clog2(N_RD+1)-1:0] rd_inflight,
    input wire [$clog2(N_TRK):0] snp_queue_depth,
    input wire [$clog2(N_TRK)+1:0] egr_queue_depth,

    // high-water marks
    input wire hwm_clear,
    output wire [$clog2(N_TRK):0] hwm_occupancy,
    output wire [$clog2(N_RD+1)-1:0] hwm_rd_inflight,
    output wire [$clog2(N_TRK):0] hwm_snp_queue,
    output wire [$clog2(N_TRK)+1:0] hwm_egr_queue
);

  localparam COUNTERS = 16;
  localparam COUNT_W = 48;
  localparam HIGH_W = COUNT_W - LOW_W;
  localparam TRK_W = $clog2(N_TRK);
  localparam RD_CNT_W = $clog2(N_RD + 1);
  localparam EVT_SPACE = 1 << `GHA_EVT_W;

  // select values past the last event count nothing
  wire [EVT_SPACE-1:0] events_padded = {{(EVT_SPACE - `GHA_EVT_NUM) {1'b0}}, events};

  genvar n;
  generate
    for (n = 0; n < COUNTERS; n = n + 1) begin : g_counter
      wire [`GHA_EVT_W-1:0] select = evc_sel[n*`GHA_EVT_W+:`GHA_EVT_W];
      reg hit_reg;
      reg [LOW_W-1:0] low_reg;
      reg [LOW_W-1:0] low_next_reg;
      reg low_full_reg;
      reg carry_reg;
      reg [HIGH_W-1:0] high_reg;
      reg [HIGH_W-1:0] high_next_reg;

      // The freeze and the clear gate the event of their own cycle, so a write that completes in
      // cycle c acts on the events from cycle c + 1 on.
      always @(posedge clk) begin
        if (!rst_n || evc_clear) begin
          hit_reg <= 1'b0;
        end else begin
          hit_reg <= events_padded[select] && !evc_freeze;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || evc_clear) begin
          low_reg <= {LOW_W{1'b0}};
          low_next_reg <= {{(LOW_W - 1) {1'b0}}, 1'b1};
          low_full_reg <= 1'b0;
          carry_reg <= 1'b0;
          high_reg <= {HIGH_W{1'b0}};
          high_next_reg <= {{(HIGH_W - 1) {1'b0}}, 1'b1};
        end else begin
          if (hit_reg) begin
            low_reg <= low_next_reg;
            low_next_reg <= low_next_reg + 1'b1;
            low_full_reg <= &low_next_reg;
          end
          carry_reg <= hit_reg && low_full_reg;
          if (carry_reg) begin
            high_reg <= high_next_reg;
            high_next_reg <= high_next_reg + 1'b1;
          end
        end
      end

      // A pending carry and a hit on a full low half never coincide, because the carry leaves the
      // low half at zero.
      wire high_step = carry_reg || (hit_reg && low_full_reg);
      wire [HIGH_W-1:0] high_shown = high_step ? high_next_reg : high_reg;
      wire [LOW_W-1:0] low_shown = hit_reg ? low_next_reg : low_reg;

      assign evc_values[n*COUNT_W+:COUNT_W] = {high_shown, low_shown};
    end
  endgenerate

  // high-water marks
  reg [TRK_W:0] hwm_occupancy_reg;
  reg [RD_CNT_W-1:0] hwm_rd_inflight_reg;
  reg [TRK_W:0] hwm_snp_queue_reg;
  reg [TRK_W+1:0] hwm_egr_queue_reg;

  always @(posedge clk) begin
    if (!rst_n || hwm_clear) begin
      hwm_occupancy_reg   <= {(TRK_W + 1) {1'b0}};
      hwm_rd_inflight_reg <= {RD_CNT_W{1'b0}};
      hwm_snp_queue_reg   <= {(TRK_W + 1) {1'b0}};
      hwm_egr_queue_reg   <= {(TRK_W + 2) {1'b0}};
    end else begin
      if (occupancy > hwm_occupancy_reg) begin
        hwm_occupancy_reg <= occupancy;
      end
      if (rd_inflight > hwm_rd_inflight_reg) begin
        hwm_rd_inflight_reg <= rd_inflight;
      end
      if (snp_queue_depth > hwm_snp_queue_reg) begin
        hwm_snp_queue_reg <= snp_queue_depth;
      end
      if (egr_queue_depth > hwm_egr_queue_reg) begin
        hwm_egr_queue_reg <= egr_queue_depth;
      end
    end
  end

  assign hwm_occupancy   = hwm_occupancy_reg;
  assign hwm_rd_inflight = hwm_rd_inflight_reg;
  assign hwm_snp_queue   = hwm_snp_queue_reg;
  assign hwm_egr_queue   = hwm_egr_queue_reg;

endmodule

// Assertions of the event counters and high-water marks
`include "gha_defs.vh"

module gha_evc_checker #(
    parameter TRK_W = 7,
    parameter RD_CNT_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic [`GHA_EVT_NUM-1:0] events,
    input logic [16*`GHA_EVT_W-1:0] evc_sel,
    input logic evc_freeze,
    input logic evc_clear,
    input logic [16*48-1:0] evc_values,
    input logic [TRK_W:0] occupancy,
    input logic [RD_CNT_W-1:0] rd_inflight,
    input logic [TRK_W:0] snp_queue_depth,
    input logic [TRK_W+1:0] egr_queue_depth,
    input logic hwm_clear,
    input logic [TRK_W:0] hwm_occupancy,
    input logic [RD_CNT_W-1:0] hwm_rd_inflight,
    input logic [TRK_W:0] hwm_snp_queue,
    input logic [TRK_W+1:0] hwm_egr_queue
);

  // Every shown value must be a whole count, so it moves by at most one a cycle, carry included. The
  // event of a cycle shows in the next one, so a frozen cycle leaves the next value unchanged and a
  // running counter adds exactly the event it selects.
  wire [(1<<`GHA_EVT_W)-1:0] events_padded = {{((1 << `GHA_EVT_W) - `GHA_EVT_NUM) {1'b0}}, events};
  logic [15:0] selected;

  // We name the slices in place rather than through a wire of the generate block, because every
  // iteration would share one $past and $stable of such a wire under Verilator.
  for (genvar n = 0; n < 16; n++) begin : g_counter
    assign selected[n] = events_padded[evc_sel[n*`GHA_EVT_W+:`GHA_EVT_W]];

    a_zero_after_clear :
    assert property (@(posedge clk) disable iff (!rst_n) evc_clear |=> evc_values[n*48+:48] == 48'd0);
    a_steps_by_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        !evc_clear |=> evc_values[n*48+:48] == $past(evc_values[n*48+:48]) ||
            evc_values[n*48+:48] == $past(evc_values[n*48+:48]) + 48'd1);
    a_frozen_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        evc_freeze && !evc_clear |=> $stable(evc_values[n*48+:48]));
    a_counts_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !evc_freeze && !evc_clear |=> evc_values[n*48+:48] ==
            $past(evc_values[n*48+:48]) + {47'd0, $past(selected[n])});

    // a select past the last event counts nothing
    a_unused_select_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        evc_sel[n*`GHA_EVT_W+:`GHA_EVT_W] >= `GHA_EVT_W'(`GHA_EVT_NUM) && !evc_clear |=>
            $stable(evc_values[n*48+:48]));
  end

  // marks cover the level and only fall on a clear
  a_occupancy_covered :
  assert property (@(posedge clk) disable iff (!rst_n) !hwm_clear |=> hwm_occupancy >= $past(
      occupancy
  ));
  a_rd_covered :
  assert property (@(posedge clk) disable iff (!rst_n) !hwm_clear |=> hwm_rd_inflight >= $past(
      rd_inflight
  ));
  a_snp_covered :
  assert property (@(posedge clk) disable iff (!rst_n) !hwm_clear |=> hwm_snp_queue >= $past(
      snp_queue_depth
  ));
  a_egr_covered :
  assert property (@(posedge clk) disable iff (!rst_n) !hwm_clear |=> hwm_egr_queue >= $past(
      egr_queue_depth
  ));
  a_marks_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !hwm_clear |=> hwm_occupancy >= $past(
      hwm_occupancy
  ) && hwm_rd_inflight >= $past(
      hwm_rd_inflight
  ) && hwm_snp_queue >= $past(
      hwm_snp_queue
  ) && hwm_egr_queue >= $past(
      hwm_egr_queue
  ));
  a_marks_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      hwm_clear |=> hwm_occupancy == '0 && hwm_rd_inflight == '0 && hwm_snp_queue == '0 &&
          hwm_egr_queue == '0);

endmodule

bind gha_evc gha_evc_checker #(
    .TRK_W(TRK_W),
    .RD_CNT_W(RD_CNT_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .events(events),
    .evc_sel(evc_sel),
    .evc_freeze(evc_freeze),
    .evc_clear(evc_clear),
    .evc_values(evc_values),
    .occupancy(occupancy),
    .rd_inflight(rd_inflight),
    .snp_queue_depth(snp_queue_depth),
    .egr_queue_depth(egr_queue_depth),
    .hwm_clear(hwm_clear),
    .hwm_occupancy(hwm_occupancy),
    .hwm_rd_inflight(hwm_rd_inflight),
    .hwm_snp_queue(hwm_snp_queue),
    .hwm_egr_queue(hwm_egr_queue)
);

// Assertions of the debug unit
`include "gha_defs.vh"

module gha_dbg_checker (
    input logic clk,
    input logic rst_n,

    // outputs of the unit
    input logic dbg_reg_read,
    input logic window_read,
    input logic [31:0] dbg_reg_rdata,
    input logic int_trigger,
    input logic int_fail,
    input logic int_done,

    // trigger engine
    input logic armed,
    input logic sample_trigger,
    input logic [`GHA_DBG_STATE_W-1:0] state,
    input logic [2*`GHA_DBG_CNT_W-1:0] cnt_value,

    // trace buffer
    input logic running,
    input logic open,
    input logic done,
    input logic wrapped,
    input logic mode_circular,
    input logic cmd_start,
    input logic store,
    input logic load,
    input logic close,
    input logic [`GHA_DBG_TRACE_PTR_W-1:0] wr_ptr,
    input logic [31:0] entry_time,
    input logic ram_ce,
    input logic ram_we
);

  localparam CNT_W = `GHA_DBG_CNT_W;
  localparam PTR_W = `GHA_DBG_TRACE_PTR_W;
  localparam STOP_LATENCY = `GHA_DBG_STOP_LATENCY;

  // Cycle number as the specification counts it, kept apart from the unit's own stamp.
  logic [31:0] cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 32'd1;
  end

  // outputs stay out of the way of the functional logic
  a_rdata_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) !dbg_reg_read |-> dbg_reg_rdata == '0);
  a_interrupts_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({int_trigger, int_fail, int_done}));

  // An entry that no capture has written holds no defined value, so the window may read unknown.
  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbg_reg_read && !window_read |-> !$isunknown(dbg_reg_rdata));
  a_trigger_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) int_trigger |-> $past(sample_trigger));
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) int_done |-> $past(close && !cmd_start));

  // engine at rest while disarmed
  a_disarmed_rests :
  assert property (@(posedge clk) disable iff (!rst_n)
      !armed |=> state == '0 && cnt_value == '0);
  a_disarmed_no_action :
  assert property (@(posedge clk) disable iff (!rst_n) !armed |-> !sample_trigger);

  // Counters only count up by one, saturate, or clear. The $past takes the port slice rather than
  // the loop's wire, because Verilator gives every iteration one $past of such a wire.
  for (genvar c = 0; c < 2; c++) begin : g_counter
    wire [CNT_W-1:0] value = cnt_value[c*CNT_W+:CNT_W];

    a_counter_steps :
    assert property (@(posedge clk) disable iff (!rst_n)
        ##1 value == '0 || value == $past(cnt_value[c*CNT_W+:CNT_W]) ||
            value == $past(cnt_value[c*CNT_W+:CNT_W]) + 1'b1);
    a_counter_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
        &value |=> &value || value == '0);
  end

  // RAM port: one access a cycle, writes only while a capture is open, reads only while stopped
  a_store_needs_open :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> open && running);
  a_no_load_while_storing :
  assert property (@(posedge clk) disable iff (!rst_n) !(store && load));
  a_load_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !running);
  a_ram_write_is_store :
  assert property (@(posedge clk) disable iff (!rst_n) ram_ce && ram_we |-> store);
  a_ram_access :
  assert property (@(posedge clk) disable iff (!rst_n) ram_ce |-> store || load);

  // pointer moves by one per stored entry, wraps once, and stops when full
  a_ptr_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cmd_start |=> wr_ptr == $past(wr_ptr) + PTR_W'($past(store)));
  a_ptr_start :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_start |=> wr_ptr == '0 && !wrapped);
  a_wrap_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(wrapped) |-> $past(store) && wr_ptr == '0);
  a_full_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
      store && !mode_circular && (&wr_ptr) |-> close);
  a_full_never_past :
  assert property (@(posedge clk) disable iff (!rst_n) store && !mode_circular |-> !wrapped);

  // The stored sample carries the cycle it was taken in, and a capture ends exactly six cycles
  // after the cycle of the sample it ends on.
  a_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      open |-> entry_time == cycle - (STOP_LATENCY - 1));
  a_close_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      close && !cmd_start |=> !running && done && !open);
  a_running_falls_on_close :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(running) |-> $past(close));
  a_close_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> open);

endmodule

// Assertions of the probe network: the request lane against the port, and the event picks
module gha_dbg_probe_checker (
    input logic clk,
    input logic rst_n,
    input logic s_req_valid,
    input logic [`GHA_REQ_OP_W-1:0] s_req_opcode,
    input logic [`GHA_NODE_W-1:0] s_req_src,
    input logic [`GHA_QOS_W-1:0] s_req_qos,
    input logic [`GHA_LINE_W-1:0] s_req_line,
    input logic s_req_stash_valid,
    input logic [`GHA_NODE_W-1:0] s_req_stash_tgt,
    input logic [`GHA_DBG_LANE_W-1:0] req_in,
    input logic [2*`GHA_EVT_W-1:0] evt_sel,
    input logic [1:0] lane_events
);

  // The REQ_IN group of a sample is formed one cycle after the port, with opcode bit 4 in bit 60,
  // stash_valid in bit 61 and the stash target in the low HTID bits.
  a_req_in_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(s_req_valid) |-> req_in[`GHA_LANE_VALID] &&
          req_in[`GHA_LANE_OPCODE] == $past(s_req_opcode[3:0]) &&
          req_in[`GHA_LANE_NODE] == $past(s_req_src) &&
          req_in[12:9] == $past(s_req_stash_tgt) && req_in[15:13] == 3'd0 &&
          req_in[`GHA_LANE_LINE] == $past(s_req_line) && req_in[59:58] == $past(s_req_qos) &&
          req_in[60] == $past(s_req_opcode[4]) && req_in[61] == $past(s_req_stash_valid) &&
          req_in[63:62] == 2'd0);
  a_req_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(s_req_valid) |-> req_in == '0);

  // event numbers 30 and 31 never occur
  for (genvar k = 0; k < 2; k++) begin : g_pick
    a_no_event_past_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && $past(evt_sel[k*`GHA_EVT_W+:`GHA_EVT_W]) >= `GHA_EVT_W'(`GHA_EVT_NUM) |->
            !lane_events[k]);
  end

endmodule

bind gha_dbg_probe gha_dbg_probe_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_valid(s_req_valid),
    .s_req_opcode(s_req_opcode),
    .s_req_src(s_req_src),
    .s_req_qos(s_req_qos),
    .s_req_line(s_req_line),
    .s_req_stash_valid(s_req_stash_valid),
    .s_req_stash_tgt(s_req_stash_tgt),
    .req_in(group[`GHA_PRB_REQ_IN]),
    .evt_sel(evt_sel),
    .lane_events(lane_events)
);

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
